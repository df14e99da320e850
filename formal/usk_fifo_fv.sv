// =============================================================================
// usk_fifo_fv.sv : proof harness for usk_fifo
// =============================================================================

module usk_fifo_fv #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pick,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  logic                       in_ready;
  logic                       out_valid;
  logic [          WIDTH-1:0] out_data;
  logic [$clog2(DEPTH+1)-1:0] count;

  // Reset in the first cycle
  logic                       initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  usk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  usk_fifo_prop #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_prop (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (pick),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
