// =============================================================================
// usk_label_sweep.sv : raster sweep, merges, retirement and feature operations
// =============================================================================

module usk_label_sweep
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Events and tallies from the input stage
    input  logic                           event_valid,
    output logic                           event_ready,
    input  usk_lab_event_t                 event_data,
    input  logic                           tally_valid,
    output logic                           tally_ready,
    input  usk_lab_tally_t                 tally_data,
    output logic                           row_release,
    // Upper runs
    output logic                           parity,
    output logic                           upper_start,
    output logic           [  RUN_IDX_W:0] upper_count,
    input  logic                           upper_valid,
    output logic                           upper_ready,
    input  usk_lab_upper_t                 upper_data,
    // Run list write
    output logic                           run_we,
    output logic           [RUN_IDX_W-1:0] run_index,
    output usk_lab_run_t                   run_entry,
    // Link lookups, merges, flatten and allocation
    output logic                           link_req,
    output logic           [  LABEL_W-1:0] link_label,
    input  logic                           link_merged,
    input  logic           [  LABEL_W-1:0] link_parent,
    input  logic           [   RANK_W-1:0] link_rank,
    input  logic                           link_poison,
    output logic                           merge_valid,
    output logic           [  LABEL_W-1:0] merge_source,
    output logic           [  LABEL_W-1:0] merge_target,
    output logic           [   RANK_W-1:0] merge_rank,
    output logic                           merge_stored,
    output logic                           row_done,
    input  logic                           row_ready,
    input  logic                           flat_active,
    input  logic                           flat_valid,
    output logic                           flat_ready,
    input  logic           [  LABEL_W-1:0] flat_winner,
    input  logic           [  LABEL_W-1:0] flat_loser,
    input  logic                           flat_poison,
    input  logic                           alloc_valid,
    input  logic           [  LABEL_W-1:0] alloc_label,
    output logic                           alloc_take,
    input  logic                           ecc_double,
    // Feature operations
    output logic                           featop_valid,
    input  logic                           featop_ready,
    output usk_featop_t                    featop_data,
    // Frame slots and errors
    input  usk_slot_t      [    SLOTS-1:0] slot_info,
    output logic                           err_valid,
    output usk_err_t                       err_data
);

  // ===========================================================================
  // Local types
  // ===========================================================================
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SWEEP,
    ST_RETIRE,
    ST_END,
    ST_FLAT,
    ST_WAIT
  } state_e;

  typedef struct packed {
    logic [LABEL_W-1:0] label;
    logic [RANK_W-1:0]  rank;
  } label_rank_t;

  typedef struct packed {
    logic               valid;
    logic [LABEL_W-1:0] source;
    logic [LABEL_W-1:0] target;
    logic [RANK_W-1:0]  rank;
  } merge_ev_t;

  typedef struct packed {
    logic [LABEL_W-1:0] root;
    logic               marked;
    logic [COL_W-1:0]   x_start;
    logic [COL_W-1:0]   x_end;
    logic               poison;
  } retire_t;

  localparam int unsigned FO_DEPTH = 4;
  localparam int unsigned FO_PTR_W = 2;
  localparam int unsigned FO_CNT_W = 3;

  // A label that was linked since it was read follows the link
  function automatic label_rank_t follow(label_rank_t current, merge_ev_t merge);
    if (merge.valid && (merge.source == current.label)) return '{merge.target, merge.rank};
    return current;
  endfunction

  // ===========================================================================
  // Row state
  // ===========================================================================
  state_e                       state;
  logic           [  ROW_W-1:0] cur_row;
  logic           [ SLOT_W-1:0] cur_slot;
  logic                         cur_first;
  logic                         cur_flush;
  logic           [  ROW_W-1:0] up_row;
  logic           [ SLOT_W-1:0] up_slot;
  logic           [RUN_IDX_W:0] run_count;
  logic           [RUN_IDX_W:0] passed;
  logic                         upper_done;
  logic                         go;

  logic           [ LABELS-1:0] continued;
  // Labels named in this row's run list
  logic           [ LABELS-1:0] stored;
  logic                         merge_stored_q;

  // Frame bookkeeping
  logic                         frame_open;
  logic           [ SLOT_W-1:0] frame_slot;
  logic           [  ROW_W-1:0] frame_last_row;
  logic           [ AREA_W-1:0] frame_unlabeled;
  logic                         frame_overflow;
  logic                         exhaust_reported;
  logic                         end_pending;
  usk_frame_end_t               end_info;

  logic                         row_begin;
  logic                         end_now;
  logic                         row_finish;

  assign upper_done = passed == upper_count;

  // ===========================================================================
  // Upper run window: link request (3), answer (2), next (1) and head (0)
  // ===========================================================================
  logic           u1_valid;
  usk_lab_upper_t u1_info;
  label_rank_t    u1_star;
  logic           u1_move;
  logic           u2_valid;
  logic           u2_fresh;
  logic           u2_poison;
  usk_lab_upper_t u2_info;
  label_rank_t    u2_held;
  label_rank_t    u2_now;
  logic           u2_link_poison;
  logic           u2_move;
  logic           u3_valid;
  logic           u3_new;
  logic           u3_fresh;
  logic           u3_poison;
  usk_lab_upper_t u3_info;
  label_rank_t    u3_held;
  label_rank_t    u3_now;
  logic           u3_link_poison;
  logic           u3_move;
  logic           u3_load;

  logic           u0_valid;
  // The head's live label and rank are kept in u0_star
  /* verilator lint_off UNUSEDSIGNAL */
  usk_lab_upper_t u0_info;
  /* verilator lint_on UNUSEDSIGNAL */
  label_rank_t    u0_star;

  merge_ev_t      decision;
  merge_ev_t      merge_q;

  // A link answer arrives two cycles after its request. It misses the merge
  // written in the request cycle and the decisions of that cycle and the
  // next, so all three are kept and replayed on the answer.
  label_rank_t    ask_base;
  merge_ev_t      ask_miss_a;
  merge_ev_t      ask_miss_b;
  label_rank_t    answer_base;
  merge_ev_t      answer_miss_a;
  merge_ev_t      answer_miss_b;
  merge_ev_t      answer_miss_c;
  label_rank_t    answer_now;

  always_comb begin
    label_rank_t base;
    base = answer_base;
    if (link_merged) base = '{link_parent, link_rank};
    answer_now = follow(follow(follow(base, answer_miss_a), answer_miss_b), answer_miss_c);
  end

  // The answer lands in slot 3 when its run has not moved on since the
  // request, otherwise in slot 2
  assign u3_now         = u3_fresh ? answer_now : u3_held;
  assign u3_link_poison = u3_fresh ? link_poison : u3_poison;
  assign u2_now         = u2_fresh ? answer_now : u2_held;
  assign u2_link_poison = u2_fresh ? link_poison : u2_poison;

  // ===========================================================================
  // Sweep step
  // ===========================================================================
  // Row fields of an event are read only when the row starts
  /* verilator lint_off UNUSEDSIGNAL */
  usk_lab_event_t             ev;
  usk_run_t                   piece;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       piece_taken;
  logic                       piece_active;
  logic                       marker_active;
  logic                       fo_room;

  logic                       do_touch;
  logic                       do_pass;
  logic                       do_piece;
  logic                       do_pop;
  logic                       piece_base;
  logic                       pop_base;
  logic                       touch2_cand;
  logic                       do_touch2;
  logic                       piece_done2;
  logic                       do_row_end;
  logic                       marker_needed;

  logic           [  COL_W:0] piece_start_m1;
  logic           [  COL_W:0] piece_end_p1;
  logic           [  COL_W:0] upper_end_p1;
  logic           [COL_W-1:0] scan_seen;

  assign ev             = event_data;
  assign piece          = event_data.piece;

  assign piece_active   = (state == ST_SWEEP) && event_valid && ev.has_piece && !piece_taken;
  assign marker_active  = (state == ST_SWEEP) && event_valid && !piece_active;

  assign piece_start_m1 = {1'b0, piece.x_start} - (COL_W + 1)'(1);
  assign piece_end_p1   = {1'b0, piece.x_end} + (COL_W + 1)'(1);
  assign upper_end_p1   = {1'b0, u0_info.x_end} + (COL_W + 1)'(1);

  always_comb begin
    do_touch   = 1'b0;
    do_pass    = 1'b0;
    piece_base = 1'b0;
    pop_base   = 1'b0;
    if (piece_active) begin
      if (cur_first) begin
        piece_base = 1'b1;
        do_pass    = u0_valid;
      end else if (u0_valid) begin
        // Touch test for 8-connectivity: c <= b + 1 and d >= a - 1
        if ((piece.x_start != '0) && ({1'b0, u0_info.x_end} < piece_start_m1)) begin
          do_pass = 1'b1;
        end else if ({1'b0, u0_info.x_start} <= piece_end_p1) begin
          do_touch = 1'b1;
          if (u0_info.x_end <= piece.x_end) begin
            do_pass = 1'b1;
            // The piece also ends here when the next upper run cannot touch it
            piece_base = u1_valid ? ({1'b0, u1_info.x_start} > piece_end_p1) :
                (passed + (RUN_IDX_W + 1)'(1) == upper_count);
          end else begin
            piece_base = 1'b1;
          end
        end else begin
          piece_base = 1'b1;
        end
      end else if (upper_done) begin
        piece_base = 1'b1;
      end
    end else if (marker_active) begin
      // An event without a marker leaves with its piece, so this one has one
      if (u0_valid && (cur_first || ev.row_end || (upper_end_p1 <= {1'b0, ev.scan_col}))) begin
        do_pass = 1'b1;
      end else if (u0_valid || upper_done || !ev.row_end) begin
        pop_base = 1'b1;
      end
    end else if ((state == ST_SWEEP) && u0_valid && (upper_end_p1 <= {1'b0, scan_seen})) begin
      // An upper run that arrives after the marker that passed it still
      // retires, without waiting for more input
      do_pass = 1'b1;
    end
    if (!go) begin
      do_touch   = 1'b0;
      do_pass    = 1'b0;
      piece_base = 1'b0;
      pop_base   = 1'b0;
    end
    if (piece_base && !marker_needed) pop_base = 1'b1;
  end

  // A second upper run that also touches the piece is taken in the same cycle
  // when at most one of the two touches merges
  assign touch2_cand = do_touch && do_pass && !piece_base && u1_valid &&
      ({1'b0, u1_info.x_start} <= piece_end_p1) && (u1_info.root != NO_LABEL) &&
      (u0_info.root != NO_LABEL);
  assign piece_done2 = do_touch2 && (u1_info.x_end > piece.x_end);
  assign do_piece = piece_base || piece_done2;
  assign do_pop = pop_base || (piece_done2 && !marker_needed);

  // The marker of a finished piece needs a cycle of its own only when it can
  // retire the upper run that will be at the head
  always_comb begin
    logic           next_valid;
    logic [COL_W:0] next_end_p1;
    logic           done_after;
    next_valid = do_pass ? u1_valid : u0_valid;
    next_end_p1 = do_pass ? ({1'b0, u1_info.x_end} + (COL_W + 1)'(1)) : upper_end_p1;
    done_after = (passed + (RUN_IDX_W + 1)'(do_pass)) == upper_count;
    marker_needed = ev.has_marker && (next_valid ?
        (cur_first || ev.row_end || (next_end_p1 <= {1'b0, ev.scan_col})) :
        (ev.row_end && !done_after));
  end

  assign do_row_end  = do_pop && ev.has_marker && ev.row_end;
  assign event_ready = do_pop;

  // ===========================================================================
  // Merge decision
  // ===========================================================================
  logic [LABEL_W-1:0] v_label;
  logic [ RANK_W-1:0] v_rank;
  logic               v_poison;
  logic [  COL_W-1:0] run_start;
  logic [LABEL_W-1:0] v_next;
  logic [ RANK_W-1:0] v_next_rank;
  logic               touch_live;
  logic               touch_poison;

  assign touch_live   = do_touch && (u0_info.root != NO_LABEL);

  // A run that meets an upper run dropped for an uncorrectable error carries
  // the poison into its own record
  assign touch_poison = do_touch && u0_info.poison;

  // One touch: the higher-ranked root is linked to the lower-ranked one
  function automatic void decide(input logic live, input label_rank_t v, input label_rank_t z,
                                 output merge_ev_t merge, output label_rank_t v_out);
    merge = '0;
    v_out = v;
    if (live) begin
      if (v.label == NO_LABEL) begin
        v_out = z;
      end else if (z.label != v.label) begin
        if (z.rank < v.rank) begin
          merge = '{1'b1, v.label, z.label, z.rank};
          v_out = z;
        end else begin
          merge = '{1'b1, z.label, v.label, v.rank};
        end
      end
    end
  endfunction

  merge_ev_t                decision0;
  merge_ev_t                decision1;
  label_rank_t              v_after0;
  label_rank_t              v_after1;
  label_rank_t              z_second;
  // Rank of the linked root, for the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [RANK_W-1:0] decision_source_rank;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    decide(touch_live, '{v_label, v_rank}, u0_star, decision0, v_after0);
    z_second = follow(u1_star, decision0);
    decide(touch2_cand, v_after0, z_second, decision1, v_after1);
    do_touch2   = touch2_cand && !(decision0.valid && decision1.valid);
    decision    = decision0;
    v_next      = v_after0.label;
    v_next_rank = v_after0.rank;
    if (do_touch2) begin
      if (decision1.valid) decision = decision1;
      v_next      = v_after1.label;
      v_next_rank = v_after1.rank;
    end
    decision_source_rank = (decision0.source == v_label) ? v_rank : u0_star.rank;
    if (do_touch2 && decision1.valid) begin
      decision_source_rank = (decision1.source == v_after0.label) ? v_after0.rank : z_second.rank;
    end
  end

  // A merge source is always the running label or one of the two upper roots,
  // so their stored bits are read ahead and the decision only picks one. The
  // last choice, label zero, is the source of an empty decision.
  logic stored_v;
  logic stored_u0;
  logic stored_u1;
  logic stored_pick;

  assign stored_v  = stored[v_label];
  assign stored_u0 = stored[u0_star.label];
  assign stored_u1 = stored[u1_star.label];

  always_comb begin
    if (decision.source == v_label) stored_pick = stored_v;
    else if (decision.source == u0_star.label) stored_pick = stored_u0;
    else if (decision.source == u1_star.label) stored_pick = stored_u1;
    else stored_pick = stored[NO_LABEL];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_q        <= '0;
      merge_stored_q <= 1'b0;
    end else begin
      merge_q        <= decision;
      merge_stored_q <= stored_pick;
    end
  end

  assign merge_valid  = merge_q.valid;
  assign merge_source = merge_q.source;
  assign merge_target = merge_q.target;
  assign merge_rank   = merge_q.rank;
  assign merge_stored = merge_stored_q;

  // ===========================================================================
  // Piece completion and label allocation
  // ===========================================================================
  logic [   LABEL_W-1:0] final_label;
  logic [    RANK_W-1:0] final_rank;
  logic                  final_fresh;
  logic [     COL_W-1:0] start_col;
  logic [RUN_AREA_W-1:0] piece_area;
  logic                  exhausted;

  assign start_col  = piece.head ? piece.x_start : run_start;
  assign piece_area = RUN_AREA_W'(piece.x_end) - RUN_AREA_W'(piece.x_start) + RUN_AREA_W'(1);

  always_comb begin
    final_label = v_next;
    final_rank  = v_next_rank;
    final_fresh = 1'b0;
    alloc_take  = 1'b0;
    if (do_piece && (v_next == NO_LABEL) && alloc_valid) begin
      final_label = alloc_label;
      final_rank  = {cur_row, start_col};
      final_fresh = 1'b1;
      alloc_take  = 1'b1;
    end
  end

  assign exhausted = do_piece && (final_label == NO_LABEL);

  assign run_we = do_piece && !piece.open;
  assign run_index = run_count[RUN_IDX_W-1:0];
  assign run_entry = '{
          x_start: start_col,
          x_end: piece.x_end,
          label: final_label,
          rank: final_rank
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v_label     <= NO_LABEL;
      v_rank      <= '0;
      v_poison    <= 1'b0;
      run_start   <= '0;
      piece_taken <= 1'b0;
      scan_seen   <= '0;
    end else begin
      if (do_piece) begin
        run_start <= start_col;
        if (piece.open) begin
          v_label  <= final_label;
          v_rank   <= final_rank;
          v_poison <= v_poison || touch_poison;
        end else begin
          v_label  <= NO_LABEL;
          v_poison <= 1'b0;
        end
      end else begin
        if (touch_live) begin
          v_label <= v_next;
          v_rank  <= v_next_rank;
        end
        v_poison <= v_poison || touch_poison;
      end
      if (do_piece && !do_pop) piece_taken <= 1'b1;
      if (do_pop) piece_taken <= 1'b0;
      if (row_begin) scan_seen <= '0;
      else if (do_pop && ev.has_marker && (ev.scan_col > scan_seen)) scan_seen <= ev.scan_col;
    end
  end

  // ===========================================================================
  // Upper window movement
  // ===========================================================================
  assign u1_move     = u1_valid && (!u0_valid || do_pass);
  assign u2_move     = u2_valid && (!u1_valid || u1_move);
  assign u3_move     = u3_valid && (!u2_valid || u2_move);
  assign u3_load     = (state == ST_SWEEP) && upper_valid && (!u3_valid || u3_move);
  assign upper_ready = u3_load;
  assign link_req    = u3_load && (upper_data.root != NO_LABEL);
  assign link_label  = upper_data.root;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u3_valid <= 1'b0;
      u3_new   <= 1'b0;
      u3_fresh <= 1'b0;
      u2_valid <= 1'b0;
      u2_fresh <= 1'b0;
      u1_valid <= 1'b0;
      u0_valid <= 1'b0;
    end else begin
      if (u3_load) u3_valid <= 1'b1;
      else if (u3_move) u3_valid <= 1'b0;
      u3_new   <= u3_load;
      u3_fresh <= u3_new && !u3_move;
      if (u3_move) u2_valid <= 1'b1;
      else if (u2_move) u2_valid <= 1'b0;
      u2_fresh <= u3_move && u3_new;
      if (u2_move) u1_valid <= 1'b1;
      else if (u1_move) u1_valid <= 1'b0;
      if (u1_move) u0_valid <= 1'b1;
      else if (do_pass) u0_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    ask_base      <= '{upper_data.root, upper_data.rank};
    ask_miss_a    <= merge_q;
    ask_miss_b    <= decision;
    answer_base   <= ask_base;
    answer_miss_a <= ask_miss_a;
    answer_miss_b <= ask_miss_b;
    answer_miss_c <= decision;
  end

  always_ff @(posedge clk) begin
    if (u3_load) u3_info <= upper_data;
    u3_held   <= follow(u3_now, decision);
    u3_poison <= u3_link_poison;
    if (u3_move) begin
      u2_info   <= u3_info;
      u2_held   <= follow(u3_now, decision);
      u2_poison <= u3_link_poison;
    end else begin
      u2_held   <= follow(u2_now, decision);
      u2_poison <= u2_link_poison;
    end
    if (u2_move) begin
      u1_info        <= u2_info;
      u1_info.poison <= u2_info.poison || u2_link_poison;
      // An uncorrectable link drops the upper run from the sweep
      if (u2_link_poison) u1_info.root <= NO_LABEL;
      u1_star <= follow(u2_now, decision);
    end else begin
      u1_star <= follow(u1_star, decision);
    end
    if (u1_move) begin
      u0_info <= u1_info;
      u0_star <= follow(u1_star, decision);
    end else begin
      u0_star <= follow(u0_star, decision);
    end
  end

  // ===========================================================================
  // Retirement of upper runs
  // ===========================================================================
  // The queue holds a whole row of upper runs, because the encoder may send a
  // tally as late as the row end and the sweep must not wait for it.
  localparam int unsigned RETIRE_W = $bits(retire_t);

  logic    [RUN_IDX_W-1:0] retire_wptr;
  logic    [RUN_IDX_W-1:0] retire_rptr;
  logic    [  RUN_IDX_W:0] retire_stored;
  logic                    retire_read;
  logic                    retire_read_q;
  logic    [ RETIRE_W-1:0] retire_rdata;
  logic                    retire_valid;
  retire_t                 retire_hold;
  retire_t                 retire_top;
  retire_t                 retire_push;
  logic                    retire_go;
  logic                    tally_drain;
  logic                    retire_close;
  logic                    retire_add;
  logic                    retire_empty;

  assign retire_push = '{
          root: u0_info.root,
          marked: u0_info.marked,
          x_start: u0_info.x_start,
          x_end: u0_info.x_end,
          poison: u0_info.poison
      };

  usk_ram_1r1w #(
      .WIDTH(RETIRE_W),
      .DEPTH(RUNS)
  ) u_retire (
      .clk  (clk),
      .re   (retire_read),
      .raddr(retire_rptr),
      .rdata(retire_rdata),
      .we   (do_pass),
      .waddr(retire_wptr),
      .wdata(retire_push)
  );

  assign retire_top = retire_read_q ? retire_t'(retire_rdata) : retire_hold;
  assign retire_read = (retire_stored != '0) && (!retire_valid || retire_go);
  assign retire_empty = (retire_stored == '0) && !retire_valid && !tally_valid;

  // An upper run retires with its tally, or without one on a first or flush
  // row and at the row end. Retirement waits for the flatten of the row
  // above, because its merges must reach the store before any root closes.
  assign retire_go = go && retire_valid && !flat_active &&
      (tally_valid || (state == ST_RETIRE) || cur_first || cur_flush);
  assign tally_drain = go && (state == ST_RETIRE) && (retire_stored == '0) && !retire_valid &&
      tally_valid;
  assign tally_ready = (retire_go && tally_valid) || tally_drain;

  assign retire_add = retire_go && tally_valid && (retire_top.root != NO_LABEL) &&
      ((tally_data.q1 != '0) || (tally_data.q2 != '0));
  assign retire_close = retire_go && retire_top.marked && (retire_top.root != NO_LABEL) &&
      !continued[retire_top.root];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_wptr   <= '0;
      retire_rptr   <= '0;
      retire_stored <= '0;
      retire_read_q <= 1'b0;
      retire_valid  <= 1'b0;
    end else begin
      if (do_pass) retire_wptr <= retire_wptr + RUN_IDX_W'(1);
      if (retire_read) retire_rptr <= retire_rptr + RUN_IDX_W'(1);
      retire_stored <= retire_stored + (RUN_IDX_W + 1)'(do_pass) - (RUN_IDX_W + 1)'(retire_read);
      retire_read_q <= retire_read;
      if (retire_read) retire_valid <= 1'b1;
      else if (retire_go) retire_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    retire_hold <= retire_top;
  end

  // ===========================================================================
  // Row sequencing
  // ===========================================================================
  assign row_begin   = (state == ST_IDLE) && event_valid && row_ready;
  assign end_now     = (event_data.first_row || event_data.flush) && frame_open;
  assign row_finish  = (state == ST_WAIT) && row_ready;
  assign upper_start = row_begin;
  assign row_done    = state == ST_FLAT;
  assign row_release = row_finish;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      parity      <= 1'b0;
      upper_count <= '0;
      run_count   <= '0;
      passed      <= '0;
      cur_row     <= '0;
      cur_slot    <= '0;
      cur_first   <= 1'b0;
      cur_flush   <= 1'b0;
      up_row      <= '0;
      up_slot     <= '0;
      continued   <= '0;
      stored      <= '0;
    end else begin
      if (do_pass) passed <= passed + (RUN_IDX_W + 1)'(1);
      if (run_we) run_count <= run_count + (RUN_IDX_W + 1)'(1);
      if (touch_live) continued[u0_info.root] <= 1'b1;
      if (do_touch2) continued[u1_info.root] <= 1'b1;
      if (run_we) stored[final_label] <= 1'b1;
      case (state)
        ST_IDLE: begin
          if (row_begin) begin
            state     <= ST_SWEEP;
            cur_row   <= event_data.row;
            cur_slot  <= event_data.slot;
            cur_first <= event_data.first_row;
            cur_flush <= event_data.flush;
            run_count <= '0;
            passed    <= '0;
            continued <= '0;
            stored    <= '0;
          end
        end
        ST_SWEEP: begin
          if (do_row_end) state <= ST_RETIRE;
        end
        ST_RETIRE: begin
          if (retire_empty) state <= ST_END;
        end
        ST_END: begin
          if (!end_pending || go) state <= ST_FLAT;
        end
        ST_FLAT: begin
          state <= ST_WAIT;
        end
        ST_WAIT: begin
          if (row_finish) begin
            state       <= ST_IDLE;
            parity      <= !parity;
            upper_count <= run_count;
            up_row      <= cur_row;
            up_slot     <= cur_slot;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Frame bookkeeping
  // ===========================================================================
  logic frame_end_emit;

  assign frame_end_emit = (state == ST_END) && end_pending && go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open       <= 1'b0;
      frame_slot       <= '0;
      frame_last_row   <= '0;
      frame_unlabeled  <= '0;
      frame_overflow   <= 1'b0;
      exhaust_reported <= 1'b0;
      end_pending      <= 1'b0;
      end_info         <= '0;
    end else begin
      if (row_begin) begin
        if (end_now) begin
          end_pending         <= 1'b1;
          end_info.slot       <= frame_slot;
          end_info.overflowed <= frame_overflow;
          end_info.last_row   <= frame_last_row;
          end_info.unlabeled  <= frame_unlabeled;
          frame_open          <= 1'b0;
        end
        if (!event_data.flush) begin
          frame_open     <= 1'b1;
          frame_slot     <= event_data.slot;
          frame_last_row <= event_data.row;
        end
        if (event_data.first_row) begin
          frame_unlabeled  <= '0;
          frame_overflow   <= 1'b0;
          exhaust_reported <= 1'b0;
        end
      end
      if (exhausted) begin
        frame_unlabeled  <= frame_unlabeled + AREA_W'(piece_area);
        frame_overflow   <= 1'b1;
        exhaust_reported <= 1'b1;
      end
      if (frame_end_emit) end_pending <= 1'b0;
    end
  end

  // ===========================================================================
  // Feature operations
  // ===========================================================================
  usk_featop_t fo_next;
  logic        fo_push;
  logic        flat_take;

  assign flat_take  = flat_valid && go;
  assign flat_ready = flat_take;

  always_comb begin
    fo_next = '0;

    // Piece of the current row
    fo_next.add_valid[0] = do_piece && (final_label != NO_LABEL);
    fo_next.add[0].label = final_label;
    fo_next.add[0].fresh = final_fresh;
    fo_next.add[0].poison = v_poison || touch_poison;
    fo_next.add[0].slot = cur_slot;
    fo_next.add[0].row = cur_row;
    fo_next.add[0].x_start = piece.x_start;
    fo_next.add[0].x_end = piece.x_end;
    fo_next.add[0].area = piece_area;
    fo_next.add[0].sum_x = piece.sum_x;
    fo_next.add[0].sum_x2 = piece.sum_x2;
    fo_next.add[0].gray_sum = piece.gray_sum;
    fo_next.add[0].gray_min = piece.gray_min;
    fo_next.add[0].gray_max = piece.gray_max;
    fo_next.add[0].q1 = piece.q1;
    fo_next.add[0].q2 = piece.q2;
    fo_next.add[0].q3 = piece.q3;
    fo_next.add[0].qd = piece.qd;

    // Tally of an upper run, to its root at the previous row end
    fo_next.add_valid[1] = retire_add;
    fo_next.add[1].label = retire_top.root;
    fo_next.add[1].poison = retire_top.poison;
    fo_next.add[1].slot = up_slot;
    fo_next.add[1].row = up_row;
    fo_next.add[1].x_start = retire_top.x_start;
    fo_next.add[1].x_end = retire_top.x_end;
    fo_next.add[1].gray_min = '1;
    fo_next.add[1].q1 = tally_data.q1;
    fo_next.add[1].q2 = tally_data.q2;

    // Flatten merge
    fo_next.merge_valid[0] = flat_take;
    fo_next.merge[0].winner = flat_winner;
    fo_next.merge[0].loser = flat_loser;
    fo_next.merge[0].poison = flat_poison;

    // Completed component
    fo_next.close_valid[0] = retire_close;
    fo_next.close[0].label = retire_top.root;
    fo_next.close[0].slot = up_slot;

    // Frame end
    fo_next.frame_end_valid = frame_end_emit;
    fo_next.frame_end = end_info;
    fo_next.frame_end.truncated = slot_info[end_info.slot].cut ||
        slot_info[end_info.slot].status.truncated;
  end

  assign fo_push = (|fo_next.add_valid) || (|fo_next.merge_valid) || (|fo_next.close_valid) ||
      fo_next.frame_end_valid;

  usk_featop_t [FO_DEPTH-1:0] fo_mem;
  logic        [FO_PTR_W-1:0] fo_head;
  logic        [FO_PTR_W-1:0] fo_tail;
  logic        [FO_CNT_W-1:0] fo_count;
  logic                       fo_pop;

  assign fo_room = fo_count <= FO_CNT_W'(FO_DEPTH - 2);
  assign go      = fo_room;
  assign fo_pop  = featop_valid && featop_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fo_head  <= '0;
      fo_tail  <= '0;
      fo_count <= '0;
    end else begin
      if (fo_push) fo_tail <= fo_tail + FO_PTR_W'(1);
      if (fo_pop) fo_head <= fo_head + FO_PTR_W'(1);
      fo_count <= fo_count + FO_CNT_W'(fo_push) - FO_CNT_W'(fo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fo_push) fo_mem[fo_tail] <= fo_next;
  end

  assign featop_valid = fo_count != '0;
  assign featop_data  = fo_mem[fo_head];

  // ===========================================================================
  // Errors
  // ===========================================================================
  logic ecc_pending;
  logic exhaust_event;

  assign exhaust_event = exhausted && !exhaust_reported;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid   <= 1'b0;
      err_data    <= '0;
      ecc_pending <= 1'b0;
    end else begin
      err_valid <= 1'b0;
      if (exhaust_event) begin
        err_valid       <= 1'b1;
        err_data.code   <= ERR_EXHAUSTED;
        err_data.cam    <= slot_info[cur_slot].tag.cam;
        err_data.seq    <= slot_info[cur_slot].tag.seq;
        err_data.detail <= 16'(cur_row);
        if (ecc_double) ecc_pending <= 1'b1;
      end else if (ecc_double || ecc_pending) begin
        err_valid       <= 1'b1;
        err_data.code   <= ERR_ECC_DOUBLE;
        err_data.cam    <= slot_info[cur_slot].tag.cam;
        err_data.seq    <= slot_info[cur_slot].tag.seq;
        err_data.detail <= 16'(cur_row);
        ecc_pending     <= 1'b0;
      end
    end
  end

endmodule
