// =============================================================================
// usk_run_feature.sv : pixel sums of the run segments of a beat
// =============================================================================

module usk_run_feature
  import usk_pkg::*;
  import usk_run_enc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  usk_beat_pos_t             in_pos,
    input  usk_pix4_t                 in_gray,
    input  usk_beat_code_t            in_code,
    output logic                      out_valid,
    output usk_beat_pos_t             out_pos,
    output usk_beat_code_t            out_code,
    output usk_seg_feat_t  [SEGS-1:0] out_feat
);

  localparam int unsigned LANE_SUM_W = 3;
  localparam int unsigned LANE_SQ_W = 4;
  localparam int unsigned LANE_COUNT_W = 3;
  localparam int unsigned PAIR_GSUM_W = PIX_W + 1;
  localparam int unsigned COUNT_BEAT_W = BEAT_W + LANE_W;
  localparam int unsigned COUNT_SQ_W = BEAT_SQ_W + LANE_W;
  localparam int unsigned BEAT_LANE_W = BEAT_W + LANE_SUM_W;
  localparam logic [PIX_W-1:0] GRAY_TOP = '1;

  // ===========================================================================
  // Stage 1: lane masks and beat square
  // ===========================================================================
  logic                                             valid_1;
  usk_beat_pos_t                                    pos_1;
  usk_beat_code_t                                   code_1;
  usk_pix4_t                                        gray_1;
  logic           [BEAT_SQ_W-1:0]                   beat_sq_1;
  logic           [     SEGS-1:0][       LANES-1:0] mask_1;
  logic           [     SEGS-1:0][LANE_COUNT_W-1:0] count_1;
  logic           [     SEGS-1:0][  LANE_SUM_W-1:0] lane_sum_1;
  logic           [     SEGS-1:0][   LANE_SQ_W-1:0] lane_sq_1;

  logic           [     SEGS-1:0][       LANES-1:0] mask_0;
  logic           [     SEGS-1:0][LANE_COUNT_W-1:0] count_0;
  logic           [     SEGS-1:0][  LANE_SUM_W-1:0] lane_sum_0;
  logic           [     SEGS-1:0][   LANE_SQ_W-1:0] lane_sq_0;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      count_0[s]    = '0;
      lane_sum_0[s] = '0;
      lane_sq_0[s]  = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        mask_0[s][lane] = in_code.seg[s].valid
                        && (LANE_W'(lane) >= in_code.seg[s].first)
                        && (LANE_W'(lane) <= in_code.seg[s].last);
        if (mask_0[s][lane]) begin
          count_0[s]    = count_0[s] + 1'b1;
          lane_sum_0[s] = lane_sum_0[s] + LANE_SUM_W'(lane);
          lane_sq_0[s]  = lane_sq_0[s] + LANE_SQ_W'(lane * lane);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_1 <= 1'b0;
    else valid_1 <= in_valid;
  end

  always_ff @(posedge clk) begin
    pos_1      <= in_pos;
    code_1     <= in_code;
    gray_1     <= in_gray;
    beat_sq_1  <= in_pos.beat * in_pos.beat;
    mask_1     <= mask_0;
    count_1    <= count_0;
    lane_sum_1 <= lane_sum_0;
    lane_sq_1  <= lane_sq_0;
  end

  // ===========================================================================
  // Stage 2: partial products and gray pairs
  // ===========================================================================
  logic                                                         valid_2;
  usk_beat_pos_t                                                pos_2;
  usk_beat_code_t                                               code_2;
  logic           [SEGS-1:0][COUNT_BEAT_W-1:0]                  count_beat_2;
  logic           [SEGS-1:0][  COUNT_SQ_W-1:0]                  count_sq_2;
  logic           [SEGS-1:0][ BEAT_LANE_W-1:0]                  beat_lane_2;
  logic           [SEGS-1:0][  LANE_SUM_W-1:0]                  lane_sum_2;
  logic           [SEGS-1:0][   LANE_SQ_W-1:0]                  lane_sq_2;
  logic           [SEGS-1:0][             1:0][PAIR_GSUM_W-1:0] pair_sum_2;
  logic           [SEGS-1:0][             1:0][      PIX_W-1:0] pair_min_2;
  logic           [SEGS-1:0][             1:0][      PIX_W-1:0] pair_max_2;

  logic           [SEGS-1:0][             1:0][PAIR_GSUM_W-1:0] pair_sum_1;
  logic           [SEGS-1:0][             1:0][      PIX_W-1:0] pair_min_1;
  logic           [SEGS-1:0][             1:0][      PIX_W-1:0] pair_max_1;

  always_comb begin
    logic [PIX_W-1:0] low_sum;
    logic [PIX_W-1:0] high_sum;
    logic [PIX_W-1:0] low_min;
    logic [PIX_W-1:0] high_min;
    logic [PIX_W-1:0] low_max;
    logic [PIX_W-1:0] high_max;
    for (int s = 0; s < SEGS; s++) begin
      for (int pair = 0; pair < 2; pair++) begin
        low_sum             = mask_1[s][2*pair] ? gray_1[2*pair] : '0;
        high_sum            = mask_1[s][2*pair+1] ? gray_1[2*pair+1] : '0;
        low_min             = mask_1[s][2*pair] ? gray_1[2*pair] : GRAY_TOP;
        high_min            = mask_1[s][2*pair+1] ? gray_1[2*pair+1] : GRAY_TOP;
        low_max             = low_sum;
        high_max            = high_sum;
        pair_sum_1[s][pair] = PAIR_GSUM_W'(low_sum) + PAIR_GSUM_W'(high_sum);
        pair_min_1[s][pair] = (low_min < high_min) ? low_min : high_min;
        pair_max_1[s][pair] = (low_max > high_max) ? low_max : high_max;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_2 <= 1'b0;
    else valid_2 <= valid_1;
  end

  always_ff @(posedge clk) begin
    pos_2      <= pos_1;
    code_2     <= code_1;
    lane_sum_2 <= lane_sum_1;
    lane_sq_2  <= lane_sq_1;
    pair_sum_2 <= pair_sum_1;
    pair_min_2 <= pair_min_1;
    pair_max_2 <= pair_max_1;
    for (int s = 0; s < SEGS; s++) begin
      count_beat_2[s] <= COUNT_BEAT_W'(pos_1.beat) * COUNT_BEAT_W'(count_1[s]);
      count_sq_2[s]   <= COUNT_SQ_W'(beat_sq_1) * COUNT_SQ_W'(count_1[s]);
      beat_lane_2[s]  <= BEAT_LANE_W'(pos_1.beat) * BEAT_LANE_W'(lane_sum_1[s]);
    end
  end

  // ===========================================================================
  // Stage 3: segment features
  // ===========================================================================
  // Column x = 4b + l, so x^2 sums to 16 n b^2 + 8 b sum(l) + sum(l^2).
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_2;
  end

  always_ff @(posedge clk) begin
    out_pos  <= pos_2;
    out_code <= code_2;
    for (int s = 0; s < SEGS; s++) begin
      out_feat[s].sum_x <= {count_beat_2[s], 2'b00} + SEG_SUMX_W'(lane_sum_2[s]);
      out_feat[s].sum_x2 <= {count_sq_2[s], 4'b0000} + SEG_SUMX2_W'({beat_lane_2[s], 3'b000})
          + SEG_SUMX2_W'(lane_sq_2[s]);
      out_feat[s].gray_sum <= SEG_GSUM_W'(pair_sum_2[s][0]) + SEG_GSUM_W'(pair_sum_2[s][1]);
      out_feat[s].gray_min <= (pair_min_2[s][0] < pair_min_2[s][1]) ? pair_min_2[s][0]
          : pair_min_2[s][1];
      out_feat[s].gray_max <= (pair_max_2[s][0] > pair_max_2[s][1]) ? pair_max_2[s][0]
          : pair_max_2[s][1];
    end
  end

endmodule
