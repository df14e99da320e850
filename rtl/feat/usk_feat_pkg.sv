// =============================================================================
// usk_feat_pkg.sv : feature store record, operations and arithmetic
// =============================================================================

`ifndef USK_FEAT_TRIM
`define USK_FEAT_TRIM 0
`endif

package usk_feat_pkg;
  import usk_pkg::*;

  // A trimmed build keeps only the fields that the filter reads, the area
  // and the bounding box, and holds the rest at 0. It is meant for proofs,
  // and no shipped build sets it.
  localparam bit FEAT_TRIM = `USK_FEAT_TRIM;

  // ===========================================================================
  // Bank array geometry
  // ===========================================================================
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned BANK_DEPTH = LABELS / BANKS;
  localparam int unsigned BANK_ADDR_W = LABEL_W - BANK_W;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned CODE_W = secded_code_w(WORD_W);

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

  // ===========================================================================
  // Stored row
  // ===========================================================================
  // A build without GRAY_STATS stores no gray fields, so a row takes one
  // word less. Those fields are held at 0 wherever a record is built, and
  // the lean layouts below leave them out of the banks and the done queue.
  typedef struct packed {
    logic [F_AREA_W-1:0] area;
    logic [COL_W-1:0]    x_min;
    logic [COL_W-1:0]    x_max;
    logic [ROW_W-1:0]    y_min;
    logic [ROW_W-1:0]    y_max;
    logic [F_SUM_W-1:0]  sum_x;
    logic [F_SUM_W-1:0]  sum_y;
    logic [F_SUM_W-1:0]  sum_x2;
    logic [F_SUM_W-1:0]  sum_y2;
    logic [F_SUM_W-1:0]  sum_xy;
    logic [F_DIAG_W-1:0] xpy_min;
    logic [F_DIAG_W-1:0] xpy_max;
    logic [F_DIAG_W-1:0] xmy_min;
    logic [F_DIAG_W-1:0] xmy_max;
    logic [F_QUAD_W-1:0] q1;
    logic [F_QUAD_W-1:0] q2;
    logic [F_QUAD_W-1:0] q3;
    logic [F_QUAD_W-1:0] qd;
  } usk_feat_lean_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [PID_W-1:0]  pid;
    logic              poison;
    logic [COL_W-1:0]  last_end;
    usk_feat_lean_t    feat;
  } usk_frec_lean_t;

  typedef struct packed {
    logic                   frame_end;
    logic [LABEL_W-1:0]     label;
    logic [SLOT_W-1:0]      slot;
    logic                   poison;
    usk_feat_lean_t         feat;
    logic [COL_W-1:0]       last_end;
    usk_frame_end_t         end_info;
    logic [PID_W-1:0]       pid;
    logic [PID_COUNT_W-1:0] pid_count;
  } usk_done_lean_t;

  localparam int unsigned STORE_W = GRAY_STATS ? FREC_W : $bits(usk_frec_lean_t);
  localparam int unsigned DONE_STORE_W = GRAY_STATS ? $bits(usk_done_t) : $bits(usk_done_lean_t);
  localparam int unsigned WORDS = (STORE_W + WORD_W - 1) / WORD_W;
  localparam int unsigned ROW_W_BITS = WORDS * WORD_W;
  localparam int unsigned ROW_CODE_W = WORDS * CODE_W;

  typedef logic [STORE_W-1:0] usk_fstore_t;
  typedef logic [DONE_STORE_W-1:0] usk_done_store_t;

  // The gray fields are left behind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic usk_feat_lean_t feat_lean(input usk_feat_t f);
    usk_feat_lean_t l;
    l.area    = f.area;
    l.x_min   = f.x_min;
    l.x_max   = f.x_max;
    l.y_min   = f.y_min;
    l.y_max   = f.y_max;
    l.sum_x   = f.sum_x;
    l.sum_y   = f.sum_y;
    l.sum_x2  = f.sum_x2;
    l.sum_y2  = f.sum_y2;
    l.sum_xy  = f.sum_xy;
    l.xpy_min = f.xpy_min;
    l.xpy_max = f.xpy_max;
    l.xmy_min = f.xmy_min;
    l.xmy_max = f.xmy_max;
    l.q1      = f.q1;
    l.q2      = f.q2;
    l.q3      = f.q3;
    l.qd      = f.qd;
    return l;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic usk_feat_t feat_full(input usk_feat_lean_t l);
    usk_feat_t f;
    f         = '0;
    f.area    = l.area;
    f.x_min   = l.x_min;
    f.x_max   = l.x_max;
    f.y_min   = l.y_min;
    f.y_max   = l.y_max;
    f.sum_x   = l.sum_x;
    f.sum_y   = l.sum_y;
    f.sum_x2  = l.sum_x2;
    f.sum_y2  = l.sum_y2;
    f.sum_xy  = l.sum_xy;
    f.xpy_min = l.xpy_min;
    f.xpy_max = l.xpy_max;
    f.xmy_min = l.xmy_min;
    f.xmy_max = l.xmy_max;
    f.q1      = l.q1;
    f.q2      = l.q2;
    f.q3      = l.q3;
    f.qd      = l.qd;
    return f;
  endfunction

  // Fields of a trimmed build
  function automatic usk_feat_t feat_trim(input usk_feat_t f);
    usk_feat_t t;
    t       = '0;
    t.area  = f.area;
    t.x_min = f.x_min;
    t.x_max = f.x_max;
    t.y_min = f.y_min;
    t.y_max = f.y_max;
    return FEAT_TRIM ? t : f;
  endfunction

  // Record as stored, and back
  function automatic usk_fstore_t frec_store(input usk_frec_t r);
    usk_frec_lean_t l;
    l.slot     = r.slot;
    l.pid      = r.pid;
    l.poison   = r.poison;
    l.last_end = r.last_end;
    l.feat     = feat_lean(r.feat);
    return GRAY_STATS ? STORE_W'(r) : STORE_W'(l);
  endfunction

  function automatic usk_frec_t frec_load(input usk_fstore_t bits);
    usk_frec_lean_t l;
    usk_frec_t      r;
    if (GRAY_STATS) begin
      r = usk_frec_t'(FREC_W'(bits));
    end else begin
      l          = usk_frec_lean_t'($bits(usk_frec_lean_t)'(bits));
      r.slot     = l.slot;
      r.pid      = l.pid;
      r.poison   = l.poison;
      r.last_end = l.last_end;
      r.feat     = feat_full(l.feat);
    end
    r.feat = feat_trim(r.feat);
    return r;
  endfunction

  // Done entry as queued, and back
  function automatic usk_done_store_t done_store(input usk_done_t d);
    usk_done_lean_t l;
    l.frame_end = d.frame_end;
    l.label     = d.label;
    l.slot      = d.slot;
    l.poison    = d.poison;
    l.feat      = feat_lean(d.feat);
    l.last_end  = d.last_end;
    l.end_info  = d.end_info;
    l.pid       = d.pid;
    l.pid_count = d.pid_count;
    return GRAY_STATS ? DONE_STORE_W'(d) : DONE_STORE_W'(l);
  endfunction

  function automatic usk_done_t done_load(input usk_done_store_t bits);
    usk_done_lean_t l;
    usk_done_t      d;
    if (GRAY_STATS) begin
      d = usk_done_t'($bits(usk_done_t)'(bits));
    end else begin
      l           = usk_done_lean_t'($bits(usk_done_lean_t)'(bits));
      d.frame_end = l.frame_end;
      d.label     = l.label;
      d.slot      = l.slot;
      d.poison    = l.poison;
      d.feat      = feat_full(l.feat);
      d.last_end  = l.last_end;
      d.end_info  = l.end_info;
      d.pid       = l.pid;
      d.pid_count = l.pid_count;
    end
    d.feat = feat_trim(d.feat);
    return d;
  endfunction

  // Gray fields at 0 when they are not built, and the trimmed ones
  function automatic usk_frec_t frec_gray_clear(input usk_frec_t r);
    usk_frec_t o;
    o      = r;
    o.feat = feat_trim(o.feat);
    if (!GRAY_STATS) begin
      o.feat.gray_sum = '0;
      o.feat.gray_min = '0;
      o.feat.gray_max = '0;
    end
    return o;
  endfunction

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
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned VALUES = 8;
  localparam int unsigned VALUE_W = $clog2(VALUES);
  localparam int unsigned ROB_DEPTH = 128;
  localparam int unsigned ROB_W = $clog2(ROB_DEPTH);
  localparam int unsigned DONE_POP_W = $clog2(DONE_LANES + 1);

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
    OP_END   = 3'd4,
    OP_FOLD  = 3'd5
  } usk_fop_e;

  // A chained operation takes its delta from the value register that the
  // loser before it fills. An operation with link set sends the remap entry
  // of the loser it takes in, and extra_link also that of the loser before
  // that one (two losers, one winner).
  //
  // An operation with acc set belongs to a burst of updates into one hot
  // winner: a folded loser (OP_FOLD), which reads its loser, or a carrier
  // add of runs, which reads nothing. Its result goes to the accumulator
  // instead of a bank, and the flush adds the accumulated sum to the winner
  // through its own value register. The capture is the burst's first update
  // of the winner, and its result gives the winner's ID to the burst. An add
  // with limg_pair carries two runs, which take the label image places rob
  // and rob + 1.
  typedef struct packed {
    usk_fop_e           kind;
    logic [LABEL_W-1:0] label;
    logic               fresh;
    logic               chain;
    logic               acc;
    logic               capture;
    logic               flush;
    logic               poison;
    logic [SLOT_W-1:0]  slot;
    logic               limg;
    logic               limg_pair;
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

  // Slots of one transfer, in the order they are applied. The carry slot
  // takes the accumulated runs of a transfer whose merges into the hot
  // winner cannot carry them.
  localparam int unsigned OP_SLOTS = 13;
  localparam int unsigned SLOT_FLUSH = 0;
  localparam int unsigned SLOT_ADD0 = 1;
  localparam int unsigned SLOT_CARRY = 5;
  localparam int unsigned SLOT_LOSER0 = 6;
  localparam int unsigned SLOT_WIN0 = 7;
  localparam int unsigned SLOT_LOSER1 = 8;
  localparam int unsigned SLOT_WIN1 = 9;
  localparam int unsigned SLOT_CLOSE0 = 10;
  localparam int unsigned SLOT_END = 12;

  // Label image runs of one transfer, packed in run order, with its progress
  // mark and then its frame end last. A hot entry takes the ID of the burst's
  // winner.
  localparam int unsigned ROB_ALLOC = FEAT_ADD_LANES + 2;
  localparam int unsigned ROB_ALLOC_W = $clog2(ROB_ALLOC + 1);

  typedef struct packed {
    logic [ROB_ALLOC_W-1:0]        count;
    logic [ROB_ALLOC-1:0]          hot;
    usk_limg_run_t [ROB_ALLOC-1:0] entry;
  } usk_rob_list_t;

  // How one transfer takes part in a burst: a flush of the hot winner ahead
  // of the transfer, or the burst opened here, and the adds and merges
  // folded into the accumulator. label is the winner flushed, or else the
  // burst's winner. join_add joins the add of lane 1 into that of lane 0,
  // and of lane 3 into lane 2.
  typedef struct packed {
    logic                      flush;
    logic                      open;
    logic [LABEL_W-1:0]        label;
    logic [FEAT_ADD_LANES-1:0] fold_add;
    logic [1:0]                fold_win;
    logic [FEAT_ADD_LANES-1:0] capture_add;
    logic [1:0]                capture_win;
    logic [1:0]                join_add;
  } usk_burst_plan_t;

  // Accumulating operations in flight, at most every queue entry and lane stage
  localparam int unsigned ACC_COUNT_W = 8;

  // Only the kind and the accumulator flag matter
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic op_writes(input usk_fop_ctl_t ctl);
    return (ctl.kind == OP_ADD || ctl.kind == OP_WIN) && !ctl.acc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
  // Runs joined for the accumulator
  // ===========================================================================
  // A run that takes no part is zero apart from its extremes, and a tally
  // keeps only q1 and q2, so runs join field by field. The joined runs of one
  // transfer lie on one row and never overlap, so their sums fit the run
  // widths.
  function automatic usk_fop_run_t run_empty();
    usk_fop_run_t r;
    r          = '0;
    r.x_start  = '1;
    r.gray_min = GRAY_STATS ? '1 : '0;
    return r;
  endfunction

  function automatic usk_fop_run_t run_clean(input usk_fop_run_t run);
    usk_fop_run_t r;
    r = run;
    if (run.area == '0) begin
      r     = run_empty();
      r.q1  = run.q1;
      r.q2  = run.q2;
      r.pid = run.pid;
    end
    return r;
  endfunction

  // A run joined with an empty one, which only drops its ID
  function automatic usk_fop_run_t run_alone(input usk_fop_run_t run);
    usk_fop_run_t r;
    r     = run;
    r.pid = '0;
    return r;
  endfunction

  // Run sums are added as two 20-bit parts in the same way as record fields.
  // The forced low bits of the upper sums only set their carry in.
  /* verilator lint_off UNUSEDSIGNAL */
  localparam int unsigned WIDE_W = 40;
  localparam int unsigned WIDE_PART_W = WIDE_W / 2;

  function automatic logic [WIDE_W-1:0] add_wide(input logic [WIDE_W-1:0] a,
                                                 input logic [WIDE_W-1:0] b);
    logic [WIDE_PART_W:0] lower;
    logic [WIDE_PART_W:0] upper0;
    logic [WIDE_PART_W:0] upper1;
    lower  = {1'b0, a[WIDE_PART_W-1:0]} + {1'b0, b[WIDE_PART_W-1:0]};
    upper0 = {a[WIDE_W-1:WIDE_PART_W], 1'b0} + {b[WIDE_W-1:WIDE_PART_W], 1'b0};
    upper1 = {a[WIDE_W-1:WIDE_PART_W], 1'b1} + {b[WIDE_W-1:WIDE_PART_W], 1'b1};
    return {
      lower[WIDE_PART_W] ? upper1[WIDE_PART_W:1] : upper0[WIDE_PART_W:1], lower[WIDE_PART_W-1:0]
    };
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Joined runs take no ID
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic usk_fop_run_t run_join(input usk_fop_run_t a, input usk_fop_run_t b);
    usk_fop_run_t r;
    r.area     = a.area + b.area;
    r.row      = a.row | b.row;
    r.x_start  = (a.x_start < b.x_start) ? a.x_start : b.x_start;
    r.x_end    = (a.x_end > b.x_end) ? a.x_end : b.x_end;
    r.gray_sum = RUN_GSUM_W'(add_wide(WIDE_W'(a.gray_sum), WIDE_W'(b.gray_sum)));
    r.gray_min = (a.gray_min < b.gray_min) ? a.gray_min : b.gray_min;
    r.gray_max = (a.gray_max > b.gray_max) ? a.gray_max : b.gray_max;
    r.sum_x    = RUN_SUMX_W'(add_wide(WIDE_W'(a.sum_x), WIDE_W'(b.sum_x)));
    r.sum_x2   = RUN_SUMX2_W'(add_wide(WIDE_W'(a.sum_x2), WIDE_W'(b.sum_x2)));
    r.sum_y    = YN_W'(add_wide(WIDE_W'(a.sum_y), WIDE_W'(b.sum_y)));
    r.sum_y2   = YYN_W'(add_wide(WIDE_W'(a.sum_y2), WIDE_W'(b.sum_y2)));
    r.sum_xy   = YSX_W'(add_wide(WIDE_W'(a.sum_xy), WIDE_W'(b.sum_xy)));
    r.q1       = a.q1 + b.q1;
    r.q2       = a.q2 + b.q2;
    r.q3       = a.q3 + b.q3;
    r.qd       = a.qd + b.qd;
    r.pid      = '0;
    if (!GRAY_STATS) begin
      r.gray_sum = '0;
      r.gray_min = '0;
      r.gray_max = '0;
    end
    return r;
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
    r.feat.gray_min = GRAY_STATS ? '1 : '0;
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
    return frec_gray_clear(r);
  endfunction

  // Only the high halves of the record are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic usk_high_t frec_high(input usk_frec_t r);
    usk_high_t h;
    h[0] = GRAY_STATS ? HIGH_W'(r.feat.gray_sum[F_GSUM_W-1:LOW_W]) : '0;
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
    return frec_gray_clear(o);
  endfunction

  // Record fields are added as two 16-bit parts, the upper part for both
  // carries out of the lower one. The update stages and the accumulator
  // close a loop through these adders every cycle, and a plain 32-bit adder
  // there misses the clock.
  localparam int unsigned ADD_W = 32;
  localparam int unsigned PART_W = ADD_W / 2;

  // The forced low bits of the upper sums only set their carry in
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ADD_W:0] add_split(input logic [ADD_W-1:0] a, input logic [ADD_W-1:0] b,
                                               input logic carry);
    logic [  PART_W:0] lower;
    logic [PART_W+1:0] upper0;
    logic [PART_W+1:0] upper1;
    lower  = {1'b0, a[PART_W-1:0]} + {1'b0, b[PART_W-1:0]} + (PART_W + 1)'(carry);
    upper0 = {1'b0, a[ADD_W-1:PART_W], 1'b0} + {1'b0, b[ADD_W-1:PART_W], 1'b0};
    upper1 = {1'b0, a[ADD_W-1:PART_W], 1'b1} + {1'b0, b[ADD_W-1:PART_W], 1'b1};
    return {lower[PART_W] ? upper1[PART_W+1:1] : upper0[PART_W+1:1], lower[PART_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A carry out of the high half wraps, as the sums never reach 64 bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HIGH_W-1:0] add_high(input logic [HIGH_W-1:0] a,
                                                 input logic [HIGH_W-1:0] b, input logic carry);
    logic [ADD_W:0] sum;
    sum = add_split(a, b, carry);
    return sum[HIGH_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LOW_W:0] add_low(input logic [LOW_W-1:0] a, input logic [LOW_W-1:0] b);
    return add_split(a, b, 1'b0);
  endfunction

  // Counts narrower than the adder
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [F_QUAD_W-1:0] add_quad(input logic [F_QUAD_W-1:0] a,
                                                   input logic [F_QUAD_W-1:0] b);
    logic [ADD_W:0] sum;
    sum = add_split(ADD_W'(a), ADD_W'(b), 1'b0);
    return sum[F_QUAD_W-1:0];
  endfunction

  function automatic logic [F_AREA_W-1:0] add_area(input logic [F_AREA_W-1:0] a,
                                                   input logic [F_AREA_W-1:0] b);
    logic [ADD_W:0] sum;
    sum = add_split(ADD_W'(a), ADD_W'(b), 1'b0);
    return sum[F_AREA_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
    r.feat.area = add_area(o.area, d.area);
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
    r.feat.q1 = add_quad(o.q1, d.q1);
    r.feat.q2 = add_quad(o.q2, d.q2);
    r.feat.q3 = add_quad(o.q3, d.q3);
    r.feat.qd = add_quad(o.qd, d.qd);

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
    if (!GRAY_STATS) carry[0] = 1'b0;
    return frec_gray_clear(r);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
