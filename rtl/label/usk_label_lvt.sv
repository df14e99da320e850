// =============================================================================
// usk_label_lvt.sv : two-write RAM from copies and a live-value table
// =============================================================================

module usk_label_lvt #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned READS = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Two writes per clock, never to one address
    input  logic [      1:0]                    we,
    input  logic [      1:0][$clog2(DEPTH)-1:0] waddr,
    input  logic [      1:0][        WIDTH-1:0] wdata,
    // Reads answer one cycle later, and a read of a word being written sees
    // the old word
    input  logic [READS-1:0]                    re,
    input  logic [READS-1:0][$clog2(DEPTH)-1:0] raddr,
    output logic [READS-1:0][        WIDTH-1:0] rdata
);

  // ===========================================================================
  // Live-value table
  // ===========================================================================
  // One bit per word names the write lane that wrote it last
  logic [DEPTH-1:0] live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int word = 0; word < DEPTH; word++) live[word] <= 1'b0;
    end else begin
      if (we[0]) live[waddr[0]] <= 1'b0;
      if (we[1]) live[waddr[1]] <= 1'b1;
    end
  end

  // ===========================================================================
  // One copy per write lane and read port
  // ===========================================================================
  logic [      1:0][READS-1:0][WIDTH-1:0] copy_rdata;
  logic [READS-1:0]                       pick;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    for (genvar port = 0; port < READS; port++) begin : g_port
      usk_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_copy (
          .clk  (clk),
          .re   (re[port]),
          .raddr(raddr[port]),
          .rdata(copy_rdata[lane][port]),
          .we   (we[lane]),
          .waddr(waddr[lane]),
          .wdata(wdata[lane])
      );
    end
  end

  for (genvar port = 0; port < READS; port++) begin : g_pick
    always_ff @(posedge clk) begin
      if (re[port]) pick[port] <= live[raddr[port]];
    end
    assign rdata[port] = copy_rdata[pick[port]][port];
  end

endmodule
