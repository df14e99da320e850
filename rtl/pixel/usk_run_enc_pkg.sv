// =============================================================================
// usk_run_enc_pkg.sv : run encoder internal stage types
// =============================================================================

package usk_run_enc_pkg;
  import usk_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // A beat sees the windows of its four columns plus the row's left edge
  localparam int unsigned WINDOWS = LANES + 1;
  localparam int unsigned SEGS = 2;
  localparam int unsigned WIN_CNT_W = 4;
  localparam int unsigned SEG_GSUM_W = PIX_W + LANE_W;
  localparam int unsigned SEG_SUMX_W = COL_W + LANE_W;
  localparam int unsigned SEG_SUMX2_W = 2 * COL_W + LANE_W;
  localparam int unsigned BEAT_SQ_W = 2 * BEAT_W;
  localparam int unsigned QUIET_W = $clog2(MARKER_BEATS);

  // ===========================================================================
  // Bit-quad counts of one beat
  // ===========================================================================
  typedef struct packed {
    logic [WIN_CNT_W-1:0] q1;
    logic [WIN_CNT_W-1:0] q2;
    logic [WIN_CNT_W-1:0] q3;
    logic [WIN_CNT_W-1:0] qd;
  } usk_quad_cnt_t;

  typedef struct packed {
    logic [WIN_CNT_W-1:0] q1;
    logic [WIN_CNT_W-1:0] q2;
  } usk_tally_cnt_t;

  // ===========================================================================
  // Run segments inside one beat
  // ===========================================================================
  // closes: the run ends in this beat rather than in a later one
  typedef struct packed {
    logic              valid;
    logic              closes;
    logic [LANE_W-1:0] first;
    logic [LANE_W-1:0] last;
    usk_quad_cnt_t     quad;
  } usk_seg_t;

  typedef struct packed {
    logic           valid;
    logic           closes;
    usk_tally_cnt_t tally;
  } usk_upper_seg_t;

  // Decoded beat, as the window decoder leaves it
  typedef struct packed {
    usk_seg_t [SEGS-1:0]       seg;
    usk_quad_cnt_t             next_quad;
    logic                      next_set;
    logic                      full;
    usk_upper_seg_t [SEGS-1:0] upper;
    usk_tally_cnt_t            upper_next;
    logic                      upper_next_set;
  } usk_beat_code_t;

  // Pixel features of one segment
  typedef struct packed {
    logic [SEG_SUMX_W-1:0]  sum_x;
    logic [SEG_SUMX2_W-1:0] sum_x2;
    logic [SEG_GSUM_W-1:0]  gray_sum;
    logic [PIX_W-1:0]       gray_min;
    logic [PIX_W-1:0]       gray_max;
  } usk_seg_feat_t;

  // Row fields carried beside each beat
  typedef struct packed {
    logic [BEAT_W-1:0] beat;
    logic [ROW_W-1:0]  row;
    logic [SLOT_W-1:0] slot;
    logic              first_beat;
    logic              last_beat;
    logic              first_row;
    logic              last_row;
    logic              flush;
  } usk_beat_pos_t;

endpackage
