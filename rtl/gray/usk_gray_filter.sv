// =============================================================================
// usk_gray_filter.sv : binomial smoothing and Sobel magnitude of one pixel
// =============================================================================

module usk_gray_filter
  import usk_pkg::*;
(
    input  logic                             clk,
    input  logic                             enable,
    input  logic [      2:0][2:0][PIX_W-1:0] window,
    input  logic [      1:0]                 shift,
    output logic [PIX_W-1:0]                 smooth,
    output logic [PIX_W-1:0]                 sobel
);

  localparam int unsigned PAIR_W = PIX_W + 1;
  localparam int unsigned SUM_W = PIX_W + 2;
  localparam int unsigned OUTER_W = PIX_W + 3;
  localparam int unsigned TOTAL_W = PIX_W + 4;
  localparam int unsigned MAG_W = PIX_W + 3;
  localparam logic [PIX_W-1:0] PIX_MAX = '1;

  // ===========================================================================
  // Stage 1: outer pairs
  // ===========================================================================
  logic [       2:0][PAIR_W-1:0] column_pair;
  logic [       2:0][ PIX_W-1:0] column_mid;
  logic [PAIR_W-1:0]             top_pair;
  logic [PAIR_W-1:0]             bottom_pair;
  logic [ PIX_W-1:0]             top_mid;
  logic [ PIX_W-1:0]             bottom_mid;
  logic [       1:0]             shift_1;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int col = 0; col < 3; col++) begin
        column_pair[col] <= PAIR_W'(window[0][col]) + PAIR_W'(window[2][col]);
        column_mid[col]  <= window[1][col];
      end
      top_pair    <= PAIR_W'(window[0][0]) + PAIR_W'(window[0][2]);
      bottom_pair <= PAIR_W'(window[2][0]) + PAIR_W'(window[2][2]);
      top_mid     <= window[0][1];
      bottom_mid  <= window[2][1];
      shift_1     <= shift;
    end
  end

  // ===========================================================================
  // Stage 2: [1 2 1] sums of columns and rows
  // ===========================================================================
  logic [      2:0][SUM_W-1:0] column_sum;
  logic [SUM_W-1:0]            top_sum;
  logic [SUM_W-1:0]            bottom_sum;
  logic [      1:0]            shift_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int col = 0; col < 3; col++) begin
        column_sum[col] <= SUM_W'(column_pair[col]) + {1'b0, column_mid[col], 1'b0};
      end
      top_sum    <= SUM_W'(top_pair) + {1'b0, top_mid, 1'b0};
      bottom_sum <= SUM_W'(bottom_pair) + {1'b0, bottom_mid, 1'b0};
      shift_2    <= shift_1;
    end
  end

  // ===========================================================================
  // Stage 3: outer columns and gradients
  // ===========================================================================
  logic [OUTER_W-1:0] outer;
  logic [  SUM_W-1:0] inner;
  logic [  SUM_W-1:0] grad_x;
  logic [  SUM_W-1:0] grad_y;
  logic [        1:0] shift_3;

  function automatic logic [SUM_W-1:0] distance(input logic [SUM_W-1:0] a,
                                                input logic [SUM_W-1:0] b);
    return (a >= b) ? a - b : b - a;
  endfunction

  always_ff @(posedge clk) begin
    if (enable) begin
      outer   <= OUTER_W'(column_sum[0]) + OUTER_W'(column_sum[2]);
      inner   <= column_sum[1];
      grad_x  <= distance(column_sum[2], column_sum[0]);
      grad_y  <= distance(bottom_sum, top_sum);
      shift_3 <= shift_2;
    end
  end

  // ===========================================================================
  // Stage 4: results
  // ===========================================================================
  logic [PIX_W-1:0] total;
  logic [MAG_W-1:0] magnitude;
  logic [MAG_W-1:0] scaled;

  assign total     = PIX_W'((TOTAL_W'(outer) + {1'b0, inner, 1'b0}) >> 4);
  assign magnitude = MAG_W'(grad_x) + MAG_W'(grad_y);
  assign scaled    = magnitude >> shift_3;

  always_ff @(posedge clk) begin
    if (enable) begin
      smooth <= total;
      sobel  <= (scaled > MAG_W'(PIX_MAX)) ? PIX_MAX : scaled[PIX_W-1:0];
    end
  end

endmodule
