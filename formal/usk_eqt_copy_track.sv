// =============================================================================
// usk_eqt_copy_track.sv : last word written to each table address
// =============================================================================

module usk_eqt_copy_track #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Up to two writes per clock, never to one address
    input  logic [      1:0]                    we,
    input  logic [      1:0][$clog2(DEPTH)-1:0] waddr,
    input  logic [      1:0][        WIDTH-1:0] wdata,
    output logic [DEPTH-1:0]                    written,
    output logic [DEPTH-1:0][        WIDTH-1:0] word
);

  // Every copy of an array takes the same writes, so one record serves them
  // all. A word is known once written after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (we[lane]) written[waddr[lane]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (we[lane]) word[waddr[lane]] <= wdata[lane];
    end
  end

endmodule
