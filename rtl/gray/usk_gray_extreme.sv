// =============================================================================
// usk_gray_extreme.sv : 3x3 maximum and minimum of one pixel
// =============================================================================

module usk_gray_extreme
  import usk_pkg::*;
(
    input  logic                             clk,
    input  logic                             enable,
    input  logic [      2:0][2:0][PIX_W-1:0] window,
    output logic [PIX_W-1:0]                 maximum,
    output logic [PIX_W-1:0]                 minimum
);

  function automatic logic [PIX_W-1:0] larger(input logic [PIX_W-1:0] a, input logic [PIX_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [PIX_W-1:0] smaller(input logic [PIX_W-1:0] a,
                                               input logic [PIX_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Stage 1: top against bottom
  // ===========================================================================
  logic [2:0][PIX_W-1:0] edge_high;
  logic [2:0][PIX_W-1:0] edge_low;
  logic [2:0][PIX_W-1:0] mid;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int col = 0; col < 3; col++) begin
        edge_high[col] <= larger(window[0][col], window[2][col]);
        edge_low[col]  <= smaller(window[0][col], window[2][col]);
        mid[col]       <= window[1][col];
      end
    end
  end

  // ===========================================================================
  // Stage 2: columns
  // ===========================================================================
  logic [2:0][PIX_W-1:0] column_high;
  logic [2:0][PIX_W-1:0] column_low;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int col = 0; col < 3; col++) begin
        column_high[col] <= larger(edge_high[col], mid[col]);
        column_low[col]  <= smaller(edge_low[col], mid[col]);
      end
    end
  end

  // ===========================================================================
  // Stages 3 and 4: across columns
  // ===========================================================================
  logic [PIX_W-1:0] side_high;
  logic [PIX_W-1:0] side_low;
  logic [PIX_W-1:0] center_high;
  logic [PIX_W-1:0] center_low;

  always_ff @(posedge clk) begin
    if (enable) begin
      side_high   <= larger(column_high[0], column_high[2]);
      side_low    <= smaller(column_low[0], column_low[2]);
      center_high <= column_high[1];
      center_low  <= column_low[1];
      maximum     <= larger(side_high, center_high);
      minimum     <= smaller(side_low, center_low);
    end
  end

endmodule
