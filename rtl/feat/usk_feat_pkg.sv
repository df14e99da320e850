// =============================================================================
// usk_feat_pkg.sv : feature store record, operations and arithmetic
// =============================================================================

package usk_feat_pkg;
  import usk_pkg::*;

  // ===========================================================================
  // Bank array geometry
  // ===========================================================================
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned BANK_DEPTH = LABELS / BANKS;
  localparam int unsigned BANK_ADDR_W = LABEL_W - BANK_W;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS = 11;
  localparam int unsigned CODE_W = secded_code_w(WORD_W);
  localparam int unsigned ROW_W_BITS = WORDS * WORD_W;
  localparam int unsigned ROW_CODE_W = WORDS * CODE_W;

  // ===========================================================================
  // Stored record
  // ===========================================================================
  // last_end is the end column of the rightmost run on the bottom row y_max.
  // The control word keeps the frame slot and provisional ID of the label.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [PID_W-1:0]  pid;
    logic              poison;
    logic [COL_W-1:0]  last_end;
    usk_feat_t         feat;
  } usk_frec_t;

  localparam int unsigned FREC_W = $bits(usk_frec_t);
  localparam int unsigned PAD_W = ROW_W_BITS - FREC_W;

  // Sums split into a low half added in the first stage and a high half in the second
  localparam int unsigned SPLITS = 6;
  localparam int unsigned LOW_W = 32;
  localparam int unsigned HIGH_W = F_SUM_W - LOW_W;
  localparam int unsigned GSUM_HIGH_W = F_GSUM_W - LOW_W;

  typedef logic [SPLITS-1:0][HIGH_W-1:0] usk_high_t;

  // ===========================================================================
  // Update lanes, queues and their sizes
  // ===========================================================================
  // Queue and buffer depths are powers of two, because their pointers wrap
  localparam int unsigned LANES_UPD = 2;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned VALUES = 8;
  localparam int unsigned VALUE_W = $clog2(VALUES);
  localparam int unsigned ROB_DEPTH = 64;
  localparam int unsigned ROB_W = $clog2(ROB_DEPTH);

  // Cycles from issue to the RAM write. A label issued again within
  // WRITE_DELAY cycles of a write takes the written record from the lanes
  // rather than from its bank.
  localparam int unsigned WRITE_DELAY = 6;

  // ===========================================================================
  // Forwarding sources seen by the first update stage
  // ===========================================================================
  // The stage just ahead in the same lane, the output stage of either lane,
  // then the last four writes of either lane
  localparam int unsigned HISTORY = 4;
  localparam int unsigned SOURCES_FWD = 1 + LANES_UPD * (HISTORY + 1);
  localparam int unsigned SRC_MID = 0;
  localparam int unsigned SRC_OUT = 1;
  localparam int unsigned SRC_HISTORY = 1 + LANES_UPD;

  // Source of a write seen d cycles after its issue by a label issued then
  function automatic logic [SOURCES_FWD-1:0] fwd_source(input int unsigned distance,
                                                        input int unsigned lane);
    logic [SOURCES_FWD-1:0] select;
    select = '0;
    if (distance == 1) select[SRC_MID] = 1'b1;
    else if (distance == 2) select[SRC_OUT+lane] = 1'b1;
    else select[SRC_HISTORY+LANES_UPD*(distance-3)+lane] = 1'b1;
    return select;
  endfunction

  // ===========================================================================
  // Pipeline operations
  // ===========================================================================
  typedef enum logic [2:0] {
    OP_ADD   = 3'd0,
    OP_WIN   = 3'd1,
    OP_LOSER = 3'd2,
    OP_CLOSE = 3'd3,
    OP_END   = 3'd4
  } usk_fop_e;

  // A chained operation takes its delta from the value register that the
  // loser before it fills. An operation with link set sends the remap entry
  // of the loser it takes in, and extra_link also that of the loser before
  // that one (two losers, one winner).
  typedef struct packed {
    usk_fop_e           kind;
    logic [LABEL_W-1:0] label;
    logic               fresh;
    logic               chain;
    logic               poison;
    logic [SLOT_W-1:0]  slot;
    logic               limg;
    logic               link;
    logic               extra_link;
    logic [VALUE_W-1:0] value_in;
    logic [VALUE_W-1:0] value_out;
    logic [ROB_W-1:0]   rob;
  } usk_fop_ctl_t;

  // Run products
  localparam int unsigned YN_W = ROW_W + RUN_AREA_W;
  localparam int unsigned YYN_W = 2 * ROW_W + RUN_AREA_W;
  localparam int unsigned YSX_W = ROW_W + RUN_SUMX_W;

  // An add keeps its run and products in the queues, and the record delta is
  // built after issue. A run of zero area is a tally of q1 and q2 only.
  typedef struct packed {
    logic [RUN_AREA_W-1:0]  area;
    logic [ROW_W-1:0]       row;
    logic [COL_W-1:0]       x_start;
    logic [COL_W-1:0]       x_end;
    logic [RUN_GSUM_W-1:0]  gray_sum;
    logic [PIX_W-1:0]       gray_min;
    logic [PIX_W-1:0]       gray_max;
    logic [RUN_SUMX_W-1:0]  sum_x;
    logic [RUN_SUMX2_W-1:0] sum_x2;
    logic [YN_W-1:0]        sum_y;
    logic [YYN_W-1:0]       sum_y2;
    logic [YSX_W-1:0]       sum_xy;
    logic [RUN_QUAD_W-1:0]  q1;
    logic [RUN_QUAD_W-1:0]  q2;
    logic [RUN_QUAD_W-1:0]  q3;
    logic [RUN_QUAD_W-1:0]  qd;
    logic [PID_W-1:0]       pid;
  } usk_fop_run_t;

  typedef struct packed {
    usk_fop_ctl_t ctl;
    usk_fop_run_t run;
  } usk_fop_t;

  // A frame end never enters the queues, so its fields travel beside them
  typedef struct packed {
    usk_frame_end_t         info;
    logic [PID_COUNT_W-1:0] pid_count;
  } usk_fop_end_t;

  // Remap entries of one update, sent together
  typedef struct packed {
    logic [1:0]       valid;
    usk_remap_t [1:0] entry;
  } usk_link_pair_t;

  // Slots of one transfer, in the order they are applied
  localparam int unsigned OP_SLOTS = 11;
  localparam int unsigned SLOT_ADD0 = 0;
  localparam int unsigned SLOT_LOSER0 = 4;
  localparam int unsigned SLOT_WIN0 = 5;
  localparam int unsigned SLOT_LOSER1 = 6;
  localparam int unsigned SLOT_WIN1 = 7;
  localparam int unsigned SLOT_CLOSE0 = 8;
  localparam int unsigned SLOT_END = 10;

  function automatic logic op_writes(input usk_fop_e kind);
    return kind == OP_ADD || kind == OP_WIN;
  endfunction

  function automatic logic op_emits(input usk_fop_e kind);
    return kind == OP_CLOSE || kind == OP_END;
  endfunction

  // A fresh label starts from the identity record, so it reads nothing
  function automatic logic op_uses_old(input usk_fop_e kind, input logic fresh);
    return kind != OP_END && !(kind == OP_ADD && fresh);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic op_links(input usk_fop_ctl_t ctl);
    return ctl.link || ctl.extra_link;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Record arithmetic
  // ===========================================================================
  function automatic usk_frec_t frec_identity();
    usk_frec_t r;
    r               = '0;
    r.feat.x_min    = '1;
    r.feat.y_min    = '1;
    r.feat.gray_min = '1;
    r.feat.xpy_min  = '1;
    r.feat.xmy_min  = '1;
    r.pid           = PID_NONE;
    return r;
  endfunction

  // Record delta of an add, whose control word carries the slot and poison
  function automatic usk_frec_t frec_from_run(input usk_fop_run_t run, input logic poison,
                                              input logic [SLOT_W-1:0] slot);
    usk_frec_t r;
    r = frec_identity();
    if (run.area == '0) begin
      r.feat.q1 = F_QUAD_W'(run.q1);
      r.feat.q2 = F_QUAD_W'(run.q2);
    end else begin
      r.feat.area     = F_AREA_W'(run.area);
      r.feat.x_min    = run.x_start;
      r.feat.x_max    = run.x_end;
      r.feat.y_min    = run.row;
      r.feat.y_max    = run.row;
      r.feat.gray_sum = F_GSUM_W'(run.gray_sum);
      r.feat.gray_min = run.gray_min;
      r.feat.gray_max = run.gray_max;
      r.feat.sum_x    = F_SUM_W'(run.sum_x);
      r.feat.sum_y    = F_SUM_W'(run.sum_y);
      r.feat.sum_x2   = F_SUM_W'(run.sum_x2);
      r.feat.sum_y2   = F_SUM_W'(run.sum_y2);
      r.feat.sum_xy   = F_SUM_W'(run.sum_xy);
      r.feat.xpy_min  = F_DIAG_W'(run.x_start) + F_DIAG_W'(run.row);
      r.feat.xpy_max  = F_DIAG_W'(run.x_end) + F_DIAG_W'(run.row);
      r.feat.xmy_min  = F_DIAG_W'(run.x_start) - F_DIAG_W'(run.row) + F_DIAG_W'(MAX_HEIGHT);
      r.feat.xmy_max  = F_DIAG_W'(run.x_end) - F_DIAG_W'(run.row) + F_DIAG_W'(MAX_HEIGHT);
      r.feat.q1       = F_QUAD_W'(run.q1);
      r.feat.q2       = F_QUAD_W'(run.q2);
      r.feat.q3       = F_QUAD_W'(run.q3);
      r.feat.qd       = F_QUAD_W'(run.qd);
      r.last_end      = run.x_end;
    end
    r.poison = poison;
    r.slot   = slot;
    r.pid    = run.pid;
    return r;
  endfunction

  // Only the high halves of the record are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic usk_high_t frec_high(input usk_frec_t r);
    usk_high_t h;
    h[0] = HIGH_W'(r.feat.gray_sum[F_GSUM_W-1:LOW_W]);
    h[1] = r.feat.sum_x[F_SUM_W-1:LOW_W];
    h[2] = r.feat.sum_y[F_SUM_W-1:LOW_W];
    h[3] = r.feat.sum_x2[F_SUM_W-1:LOW_W];
    h[4] = r.feat.sum_y2[F_SUM_W-1:LOW_W];
    h[5] = r.feat.sum_xy[F_SUM_W-1:LOW_W];
    return h;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic usk_frec_t frec_set_high(input usk_frec_t r, input usk_high_t h);
    usk_frec_t o;
    o                                 = r;
    o.feat.gray_sum[F_GSUM_W-1:LOW_W] = h[0][GSUM_HIGH_W-1:0];
    o.feat.sum_x[F_SUM_W-1:LOW_W]     = h[1];
    o.feat.sum_y[F_SUM_W-1:LOW_W]     = h[2];
    o.feat.sum_x2[F_SUM_W-1:LOW_W]    = h[3];
    o.feat.sum_y2[F_SUM_W-1:LOW_W]    = h[4];
    o.feat.sum_xy[F_SUM_W-1:LOW_W]    = h[5];
    return o;
  endfunction

  function automatic logic [LOW_W:0] add_low(input logic [LOW_W-1:0] a, input logic [LOW_W-1:0] b);
    return {1'b0, a} + {1'b0, b};
  endfunction

  // First update stage, all but the high halves of the sums. The control word
  // is the old record's, so the delta's goes unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic usk_frec_t frec_combine_low(input usk_frec_t old, input usk_frec_t delta,
                                                 output logic [SPLITS-1:0] carry);
    usk_frec_t           r;
    logic      [LOW_W:0] sum;
    usk_feat_t           o;
    usk_feat_t           d;
    o = old.feat;
    d = delta.feat;
    r = old;

    // Counts and extremes
    r.feat.area = o.area + d.area;
    r.feat.x_min = (d.x_min < o.x_min) ? d.x_min : o.x_min;
    r.feat.x_max = (d.x_max > o.x_max) ? d.x_max : o.x_max;
    r.feat.y_min = (d.y_min < o.y_min) ? d.y_min : o.y_min;
    r.feat.y_max = (d.y_max > o.y_max) ? d.y_max : o.y_max;
    r.feat.gray_min = (d.gray_min < o.gray_min) ? d.gray_min : o.gray_min;
    r.feat.gray_max = (d.gray_max > o.gray_max) ? d.gray_max : o.gray_max;
    r.feat.xpy_min = (d.xpy_min < o.xpy_min) ? d.xpy_min : o.xpy_min;
    r.feat.xpy_max = (d.xpy_max > o.xpy_max) ? d.xpy_max : o.xpy_max;
    r.feat.xmy_min = (d.xmy_min < o.xmy_min) ? d.xmy_min : o.xmy_min;
    r.feat.xmy_max = (d.xmy_max > o.xmy_max) ? d.xmy_max : o.xmy_max;
    r.feat.q1 = o.q1 + d.q1;
    r.feat.q2 = o.q2 + d.q2;
    r.feat.q3 = o.q3 + d.q3;
    r.feat.qd = o.qd + d.qd;

    // Rightmost end on the bottom row
    r.last_end = (d.y_max > o.y_max || (d.y_max == o.y_max && delta.last_end > old.last_end)) ?
        delta.last_end : old.last_end;
    r.poison = old.poison | delta.poison;

    // Low halves of the sums
    sum = add_low(o.gray_sum[LOW_W-1:0], d.gray_sum[LOW_W-1:0]);
    r.feat.gray_sum[LOW_W-1:0] = sum[LOW_W-1:0];
    carry[0] = sum[LOW_W];
    sum = add_low(o.sum_x[LOW_W-1:0], d.sum_x[LOW_W-1:0]);
    r.feat.sum_x[LOW_W-1:0] = sum[LOW_W-1:0];
    carry[1] = sum[LOW_W];
    sum = add_low(o.sum_y[LOW_W-1:0], d.sum_y[LOW_W-1:0]);
    r.feat.sum_y[LOW_W-1:0] = sum[LOW_W-1:0];
    carry[2] = sum[LOW_W];
    sum = add_low(o.sum_x2[LOW_W-1:0], d.sum_x2[LOW_W-1:0]);
    r.feat.sum_x2[LOW_W-1:0] = sum[LOW_W-1:0];
    carry[3] = sum[LOW_W];
    sum = add_low(o.sum_y2[LOW_W-1:0], d.sum_y2[LOW_W-1:0]);
    r.feat.sum_y2[LOW_W-1:0] = sum[LOW_W-1:0];
    carry[4] = sum[LOW_W];
    sum = add_low(o.sum_xy[LOW_W-1:0], d.sum_xy[LOW_W-1:0]);
    r.feat.sum_xy[LOW_W-1:0] = sum[LOW_W-1:0];
    carry[5] = sum[LOW_W];
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
