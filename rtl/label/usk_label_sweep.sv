// =============================================================================
// usk_label_sweep.sv : two-lane raster sweep, merge decision and allocation
// =============================================================================

module usk_label_sweep
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Events from the input stage
    input  logic            [LAB_LANES-1:0]                event_valid,
    output logic            [          1:0]                event_take,
    input  usk_lab_event_t  [LAB_LANES-1:0]                event_data,
    input  logic            [          5:0][    COL_W-1:0] event_ahead_start,
    input  logic            [          5:0][    COL_W-1:0] event_ahead_end,
    input  logic            [LAB_LANES-1:0][          5:0] event_ahead_pick,
    output logic                                           row_release,
    // Upper-run window
    input  logic            [          2:0]                slot_valid,
    input  usk_lab_upper_t  [          2:0]                slot_info,
    input  usk_lab_star_t   [          2:0]                slot_star,
    input  logic            [          4:0][    COL_W-1:0] slot_ahead_start,
    input  logic            [          4:0][    COL_W-1:0] slot_ahead_end,
    output logic            [          1:0]                pass_count,
    output usk_lab_merges_t                                decision,
    output usk_lab_merges_t                                merge_q,
    // Upper rows and run lists
    output logic                                           parity,
    output logic                                           upper_start,
    output logic            [  RUN_IDX_W:0]                upper_count,
    output logic            [LAB_LANES-1:0]                run_we,
    output logic            [LAB_LANES-1:0][RUN_IDX_W-1:0] run_index,
    output usk_lab_run_t    [LAB_LANES-1:0]                run_entry,
    // Merges, row sequencing and allocation towards the table
    output logic            [LAB_LANES-1:0]                merge_stored,
    output logic                                           row_done,
    input  logic                                           row_ready,
    input  logic            [          4:0]                alloc_count,
    input  logic            [          3:0][  LABEL_W-1:0] alloc_label,
    input  logic                                           alloc_dry,
    output logic            [          1:0]                alloc_take,
    // Table queues full, so no merge may be decided
    input  logic                                           merge_hold,
    // Retirement and feature operations
    input  logic                                           go,
    input  logic                                           retire_empty,
    input  logic                                           end_pending,
    output logic                                           sweeping,
    output logic                                           retiring,
    output logic                                           ending,
    output logic                                           cur_first,
    output logic                                           cur_flush,
    output logic            [    ROW_W-1:0]                cur_row,
    output logic            [   SLOT_W-1:0]                cur_slot,
    output logic            [    ROW_W-1:0]                up_row,
    output logic            [   SLOT_W-1:0]                up_slot,
    output logic                                           row_begin,
    output logic            [          2:0]                touch_mark,
    output usk_lab_piece_t  [LAB_LANES-1:0]                piece_out,
    // Rank of each linked root, for the bound checker only
    output logic            [LAB_LANES-1:0][   RANK_W-1:0] source_rank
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

  localparam int unsigned WINDOW = 3;
  localparam int unsigned CANDS = WINDOW + 1;

  // One lane's walk along the upper window. The lane touches, passes or
  // stops at each slot in order, and stops before a touch that could make a
  // third merge in the clock.
  typedef struct packed {
    logic              done;
    logic [WINDOW-1:0] touch;
    logic [1:0]        next;
    logic [1:0]        passes;
    logic [1:0]        merges;
    logic              group;
  } walk_t;

  function automatic walk_t walk(input logic [WINDOW-1:0] valid, input logic [WINDOW-1:0] exists,
                                 input logic [WINDOW-1:0] live, input logic [WINDOW-1:0] prior,
                                 input logic [WINDOW-1:0] left, input logic [WINDOW-1:0] right,
                                 input logic [WINDOW-1:0] covers, input logic [WINDOW-1:0] beyond,
                                 input logic group, input logic [1:0] start,
                                 input logic [1:0] passes, input logic [1:0] merges);
    walk_t result;
    logic  stop;
    logic  grows;
    result = '{done: 1'b0, touch: '0, next: start, passes: passes, merges: merges, group: group};
    stop   = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (!result.done && !stop && (2'(slot) == result.next)) begin
        grows = result.group && live[slot] && !prior[slot];
        if (!exists[slot]) begin
          result.done = 1'b1;
        end else if (!valid[slot]) begin
          stop = 1'b1;
        end else if (left[slot]) begin
          if (result.passes == 2'd2) begin
            stop = 1'b1;
          end else begin
            result.passes = result.passes + 2'd1;
            result.next   = 2'(slot + 1);
          end
        end else if (right[slot]) begin
          result.done = 1'b1;
        end else if ((covers[slot] && (result.passes == 2'd2)) ||
                     ((result.merges == 2'd2) && grows)) begin
          stop = 1'b1;
        end else begin
          result.touch[slot] = 1'b1;
          result.merges      = result.merges + 2'(grows);
          result.group       = result.group || live[slot];
          if (covers[slot]) begin
            result.passes = result.passes + 2'd1;
            result.next   = 2'(slot + 1);
          end
          if (beyond[slot]) result.done = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Row state
  // ===========================================================================
  state_e                      state;
  logic          [RUN_IDX_W:0] run_count;
  logic          [RUN_IDX_W:0] passed;
  usk_lab_star_t               v;
  logic                        v_poison;
  logic          [  COL_W-1:0] run_start;
  logic                        piece_taken;
  logic                        row_finish;
  logic                        do_row_end;
  logic          [  COL_W-1:0] scan_seen;
  logic          [ LABELS-1:0] stored;
  logic          [        1:0] take_q;
  logic          [        1:0] take_now;

  assign sweeping = state == ST_SWEEP;
  assign retiring = state == ST_RETIRE;
  assign ending   = state == ST_END;

  // ===========================================================================
  // Geometry of both lanes against the window
  // ===========================================================================
  // Compares are made a cycle early for every piece and entry that can reach
  // a lane or a slot, and the shifts of this cycle pick the registered
  // results. This keeps the compares out of the loop through the step plan
  // and the queue shifts.
  localparam int unsigned AHEAD_EVENTS = 6;
  localparam int unsigned AHEAD_SLOTS = WINDOW + 2;
  localparam int unsigned SCAN_CANDS = 3;
  localparam int unsigned LEFT_FLAGS = WINDOW + 4;

  usk_run_t [   LAB_LANES-1:0]                  piece;
  logic     [   LAB_LANES-1:0][     WINDOW-1:0] left;
  logic     [   LAB_LANES-1:0][     WINDOW-1:0] right;
  logic     [   LAB_LANES-1:0][     WINDOW-1:0] covers;
  logic     [   LAB_LANES-1:0][     WINDOW-1:0] beyond;
  logic     [      WINDOW-1:0]                  exists;
  logic     [             3:0]                  left_equal;
  logic     [      WINDOW-1:0]                  live;
  logic     [      WINDOW-1:0]                  scan_ok;
  logic     [AHEAD_EVENTS-1:0][AHEAD_SLOTS-1:0] pair_left;
  logic     [AHEAD_EVENTS-1:0][AHEAD_SLOTS-1:0] pair_right;
  logic     [AHEAD_EVENTS-1:0][AHEAD_SLOTS-1:0] pair_covers;
  logic     [AHEAD_EVENTS-1:0][AHEAD_SLOTS-1:0] pair_beyond;
  logic     [ AHEAD_SLOTS-1:0][ SCAN_CANDS-1:0] pair_scan;
  logic     [  SCAN_CANDS-1:0][      COL_W-1:0] scan_cand;
  logic     [  LEFT_FLAGS-1:0]                  base_above;
  logic     [  LEFT_FLAGS-1:0]                  base_equal;
  logic     [     RUN_IDX_W:0]                  left_base;

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) piece[lane] = event_data[lane].piece;
    for (int slot = 0; slot < WINDOW; slot++) begin
      live[slot] = slot_info[slot].root != NO_LABEL;
    end
  end

  // Touch test for 8-connectivity: c <= b + 1 and d >= a - 1
  always_comb begin
    scan_cand[0] = scan_seen;
    scan_cand[1] = event_data[0].scan_col;
    scan_cand[2] = event_data[1].scan_col;
    for (int event_index = 0; event_index < AHEAD_EVENTS; event_index++) begin
      logic [COL_W:0] start_m1;
      logic [COL_W:0] end_p1;
      start_m1 = {1'b0, event_ahead_start[event_index]} - (COL_W + 1)'(1);
      end_p1   = {1'b0, event_ahead_end[event_index]} + (COL_W + 1)'(1);
      for (int entry = 0; entry < AHEAD_SLOTS; entry++) begin
        pair_left[event_index][entry] = (event_ahead_start[event_index] != '0) &&
            ({1'b0, slot_ahead_end[entry]} < start_m1);
        pair_right[event_index][entry] = {1'b0, slot_ahead_start[entry]} > end_p1;
        pair_covers[event_index][entry] = slot_ahead_end[entry] <= event_ahead_end[event_index];
        pair_beyond[event_index][entry] = slot_ahead_end[entry] >= event_ahead_end[event_index];
      end
    end
    for (int entry = 0; entry < AHEAD_SLOTS; entry++) begin
      for (int cand = 0; cand < SCAN_CANDS; cand++) begin
        pair_scan[entry][cand] =
            ({1'b0, slot_ahead_end[entry]} + (COL_W + 1)'(1)) <= {1'b0, scan_cand[cand]};
      end
    end
  end

  // Upper runs left in the row, against each count that can pass this cycle
  always_comb begin
    logic [RUN_IDX_W:0] count_next;
    count_next = row_finish ? run_count : upper_count;
    left_base  = count_next - (row_begin ? '0 : passed);
    for (int flag = 0; flag < LEFT_FLAGS; flag++) begin
      base_above[flag] = left_base > (RUN_IDX_W + 1)'(flag);
      base_equal[flag] = left_base == (RUN_IDX_W + 1)'(flag);
    end
  end

  // ===========================================================================
  // Step plan
  // ===========================================================================
  // Upper runs that the scan has passed leave first. Lane 0 then takes the
  // head event, and lane 1 the next one once the head is gone. A row-end
  // marker retires every upper run left, two per clock.
  logic  [          4:0] avail;
  logic                  lane0_piece;
  logic                  lane0_end;
  logic                  pop0;
  logic                  lane1_go;
  logic                  lane1_piece;
  logic                  lane1_cont;
  logic                  lane1_end;
  logic                  pop1;
  logic                  taken_next;
  logic                  hold;
  logic                  group_a;
  logic                  group_b;
  logic                  need0;
  logic                  need1;
  logic                  got0;
  logic                  got1;
  walk_t                 walk0;
  // The merge count after lane 1 is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  walk_t                 walk1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [          1:0] pre_passes;
  logic  [          1:0] passes_total;
  logic  [   WINDOW-1:0] touch0;
  logic  [   WINDOW-1:0] touch1;
  logic  [          1:0] takes;
  logic  [LAB_LANES-1:0] lane_done;
  logic  [LAB_LANES-1:0] lane_work;

  always_comb begin
    logic  [1:0] pass0;
    logic  [1:0] next0;
    logic  [1:0] pass1;
    logic  [1:0] next1;
    logic        done0;
    logic        done1;
    walk_t       first_walk;

    avail      = alloc_count - 5'(take_q);

    // Scan and first-row passes
    pre_passes = 2'd0;
    for (int slot = 0; slot < 2; slot++) begin
      if ((2'(slot) == pre_passes) && slot_valid[slot] && (cur_first || scan_ok[slot])) begin
        pre_passes = pre_passes + 2'd1;
      end
    end

    // Lane 0
    lane0_piece = event_valid[0] && event_data[0].has_piece && !piece_taken;
    lane0_end = event_data[0].has_marker && event_data[0].row_end;
    first_walk = '{
        done: 1'b1,
        touch: '0,
        next: pre_passes,
        passes: pre_passes,
        merges: 2'd0,
        group: lane0_piece && (v.label != NO_LABEL)
    };
    walk0 = first_walk;
    if (lane0_piece && !cur_first) begin
      walk0 = walk(
        slot_valid,
        exists,
        live,
        '0,
        left[0],
        right[0],
        covers[0],
        beyond[0],
        first_walk.group,
        pre_passes,
        pre_passes,
        2'd0
      );
    end
    done0  = !lane0_piece || walk0.done;
    touch0 = lane0_piece ? walk0.touch : '0;
    pass0  = walk0.passes;
    next0  = walk0.next;

    // A row-end marker waits for every upper run
    if (event_valid[0] && done0 && lane0_end) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        if ((2'(slot) == next0) && slot_valid[slot] && (pass0 != 2'd2)) begin
          pass0 = pass0 + 2'd1;
          next0 = next0 + 2'd1;
        end
      end
    end
    pop0 = event_valid[0] && done0 && (!lane0_end || left_equal[pass0]);
    group_a = walk0.group;
    need0 = lane0_piece && done0 && !group_a;
    got0 = need0 && (avail != 5'd0);
    hold = need0 && !got0 && !alloc_dry;

    // Lane 1, for an event after the head. A continuation of a run that has
    // no label yet waits a clock, so its label is allocated only once.
    lane1_piece = event_data[1].has_piece;
    lane1_cont = lane1_piece && !event_data[1].piece.head;
    lane1_end = event_data[1].has_marker && event_data[1].row_end;
    lane1_go = pop0 && !lane0_end && event_valid[1] &&
        (!lane1_cont || cur_first || group_a || (!lane0_piece && (v.label != NO_LABEL)));
    walk1 = '{
        done: 1'b1,
        touch: '0,
        next: next0,
        passes: pass0,
        merges: walk0.merges,
        group: lane1_cont && (lane0_piece ? group_a : (v.label != NO_LABEL))
    };
    if (lane1_go && lane1_piece && !cur_first) begin
      walk1 = walk(
        slot_valid,
        exists,
        live,
        touch0,
        left[1],
        right[1],
        covers[1],
        beyond[1],
        walk1.group,
        next0,
        pass0,
        walk0.merges
      );
    end
    done1  = !lane1_piece || walk1.done;
    touch1 = (lane1_go && lane1_piece) ? walk1.touch : '0;
    pass1  = walk1.passes;
    next1  = walk1.next;
    if (lane1_go && done1 && lane1_end) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        if ((2'(slot) == next1) && slot_valid[slot] && (pass1 != 2'd2)) begin
          pass1 = pass1 + 2'd1;
          next1 = next1 + 2'd1;
        end
      end
    end
    group_b = walk1.group;
    need1   = lane1_go && lane1_piece && done1 && !lane1_cont && !group_b;
    got1    = need1 && (avail > 5'(got0));

    // A lane-1 label that cannot be allocated now waits for the next clock
    if (need1 && !got1) begin
      lane1_go = 1'b0;
      touch1   = '0;
      done1    = 1'b0;
      pass1    = pass0;
    end
    pop1       = lane1_go && done1 && (!lane1_end || left_equal[pass1]);
    taken_next = 1'b0;
    if (lane1_go && lane1_piece && done1 && !pop1) taken_next = 1'b1;
    else if (!pop0 && lane0_piece && done0) taken_next = 1'b1;
    else if (!pop0) taken_next = piece_taken;

    passes_total = lane1_go ? pass1 : pass0;
    takes        = 2'(pop0) + 2'(pop1);
    lane_done[0] = lane0_piece && done0;
    lane_done[1] = lane1_go && lane1_piece && done1;
    lane_work[0] = lane0_piece;
    lane_work[1] = lane1_go && lane1_piece;

    if (!sweeping || !go || hold || merge_hold) begin
      takes        = 2'd0;
      passes_total = 2'd0;
      touch0       = '0;
      touch1       = '0;
      lane_done    = '0;
      lane_work    = '0;
      got0         = 1'b0;
      got1         = 1'b0;
      lane1_go     = 1'b0;
      taken_next   = piece_taken;
    end
  end

  assign event_take = takes;
  assign pass_count = passes_total;
  assign touch_mark = touch0 | touch1;

  // ===========================================================================
  // Compare results for the next cycle
  // ===========================================================================
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        logic [AHEAD_SLOTS-1:0] pick_left;
        logic [AHEAD_SLOTS-1:0] pick_right;
        logic [AHEAD_SLOTS-1:0] pick_covers;
        logic [AHEAD_SLOTS-1:0] pick_beyond;
        pick_left   = '0;
        pick_right  = '0;
        pick_covers = '0;
        pick_beyond = '0;
        for (int event_index = 0; event_index < AHEAD_EVENTS; event_index++) begin
          if (event_ahead_pick[lane][event_index]) begin
            pick_left   = pick_left | pair_left[event_index];
            pick_right  = pick_right | pair_right[event_index];
            pick_covers = pick_covers | pair_covers[event_index];
            pick_beyond = pick_beyond | pair_beyond[event_index];
          end
        end
        case (passes_total)
          2'd1: begin
            left[lane][slot]   <= pick_left[slot+1];
            right[lane][slot]  <= pick_right[slot+1];
            covers[lane][slot] <= pick_covers[slot+1];
            beyond[lane][slot] <= pick_beyond[slot+1];
          end
          2'd2: begin
            left[lane][slot]   <= pick_left[slot+2];
            right[lane][slot]  <= pick_right[slot+2];
            covers[lane][slot] <= pick_covers[slot+2];
            beyond[lane][slot] <= pick_beyond[slot+2];
          end
          default: begin
            left[lane][slot]   <= pick_left[slot];
            right[lane][slot]  <= pick_right[slot];
            covers[lane][slot] <= pick_covers[slot];
            beyond[lane][slot] <= pick_beyond[slot];
          end
        endcase
      end
    end
  end

  // The scan column that a taken marker brings in is picked as it is stored
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exists     <= '0;
      left_equal <= 4'b0001;
      scan_ok    <= '0;
    end else begin
      logic [1:0] scan_pick;
      scan_pick = 2'd0;
      for (int lane = 0; lane < LAB_LANES; lane++) begin
        if ((takes > 2'(lane)) && event_data[lane].has_marker &&
            (event_data[lane].scan_col > scan_seen)) begin
          scan_pick = 2'(lane + 1);
        end
      end
      for (int slot = 0; slot < WINDOW; slot++) begin
        exists[slot] <= base_above[slot+int'(passes_total)];
        case (passes_total)
          2'd1:    scan_ok[slot] <= !row_begin && pair_scan[slot+1][scan_pick];
          2'd2:    scan_ok[slot] <= !row_begin && pair_scan[slot+2][scan_pick];
          default: scan_ok[slot] <= !row_begin && pair_scan[slot][scan_pick];
        endcase
      end
      for (int flag = 0; flag < 4; flag++) begin
        left_equal[flag] <= base_equal[flag+int'(passes_total)];
      end
    end
  end

  // ===========================================================================
  // Merge decision
  // ===========================================================================
  // The stored bits of every candidate are read ahead, so a merge only picks
  // its source's bit
  usk_lab_star_t                              min_a;
  usk_lab_star_t                              min_b;
  logic                                       has_a;
  logic                                       has_b;
  logic          [    CANDS-1:0]              stored_cand;
  logic          [LAB_LANES-1:0][  CANDS-1:0] source_pick;
  logic          [LAB_LANES-1:0][  CANDS-1:0] source_pick_q;
  logic          [    CANDS-1:0]              stored_cand_q;

  // Stored bits are written a cycle late, so the pending writes are
  // forwarded
  logic          [LAB_LANES-1:0]              stored_we;
  logic          [LAB_LANES-1:0][LABEL_W-1:0] stored_label;

  function automatic logic stored_bit(
      input logic [LABEL_W-1:0] label, input logic [LABELS-1:0] bits,
      input logic [LAB_LANES-1:0] pending, input logic [LAB_LANES-1:0][LABEL_W-1:0] pending_label);
    logic hit;
    hit = bits[label];
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      if (pending[lane] && (pending_label[lane] == label)) hit = 1'b1;
    end
    return hit;
  endfunction

  always_comb begin
    stored_cand[0] = stored_bit(v.label, stored, stored_we, stored_label);
    for (int slot = 0; slot < WINDOW; slot++) begin
      stored_cand[slot+1] = stored_bit(slot_star[slot].label, stored, stored_we, stored_label);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LAB_LANES; lane++) stored_label[lane] <= run_entry[lane].label;
  end

  usk_label_decide u_decide (
      .v          (v),
      .slot_star  (slot_star),
      .live       (live),
      .touch0     (touch0),
      .touch1     (touch1),
      .lane_work  (lane_work),
      .lane1_cont (lane1_cont),
      .decision   (decision),
      .source_rank(source_rank),
      .source_pick(source_pick),
      .min_a      (min_a),
      .min_b      (min_b),
      .has_a      (has_a),
      .has_b      (has_b)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_q       <= '0;
      source_pick_q <= '0;
    end else begin
      merge_q       <= decision;
      source_pick_q <= source_pick;
    end
  end

  // The stored bits are picked a cycle after the merges they belong to,
  // which keeps the bitmap reads off the decision
  always_ff @(posedge clk) begin
    stored_cand_q <= stored_cand;
  end

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      merge_stored[lane] = |(source_pick_q[lane] & stored_cand_q);
    end
  end

  // ===========================================================================
  // Piece completion and label allocation
  // ===========================================================================
  usk_lab_star_t [LAB_LANES-1:0]              final_star;
  logic          [LAB_LANES-1:0]              final_fresh;
  logic          [LAB_LANES-1:0][  COL_W-1:0] start_col;
  logic          [LAB_LANES-1:0]              poison;
  logic          [LAB_LANES-1:0][LABEL_W-1:0] fresh_label;

  assign fresh_label[0] = alloc_label[take_q];
  assign fresh_label[1] = alloc_label[take_q+2'(got0)];

  always_comb begin
    logic touch_poison0;
    logic touch_poison1;
    touch_poison0 = 1'b0;
    touch_poison1 = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (touch0[slot] && slot_info[slot].poison) touch_poison0 = 1'b1;
      if (touch1[slot] && slot_info[slot].poison) touch_poison1 = 1'b1;
    end

    start_col[0]   = piece[0].head ? piece[0].x_start : run_start;
    start_col[1]   = piece[1].head ? piece[1].x_start : (lane_work[0] ? start_col[0] : run_start);

    // A run that meets an upper run dropped for an uncorrectable error
    // carries the poison into its own record
    poison[0]      = (lane_work[0] && v_poison) || touch_poison0;
    poison[1]      = (lane1_cont && (lane_work[0] ? poison[0] : v_poison)) || touch_poison1;

    final_star[0]  = has_a ? min_a : '{NO_LABEL, '0};
    final_fresh[0] = 1'b0;
    if (!has_a && got0) begin
      final_star[0]  = '{fresh_label[0], {cur_row, start_col[0]}};
      final_fresh[0] = 1'b1;
    end

    final_star[1]  = has_b ? min_b : '{NO_LABEL, '0};
    final_fresh[1] = 1'b0;
    if (!has_b) begin
      if (lane1_cont) begin
        if (lane_work[0]) final_star[1] = final_star[0];
      end else if (got1) begin
        final_star[1]  = '{fresh_label[1], {cur_row, start_col[1]}};
        final_fresh[1] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      piece_out[lane].valid = lane_done[lane];
      piece_out[lane].label = final_star[lane].label;
      piece_out[lane].fresh = final_fresh[lane];
      piece_out[lane].poison = poison[lane];
      piece_out[lane].piece = piece[lane];
      run_entry[lane] = '{
          x_start: start_col[lane],
          x_end: piece[lane].x_end,
          label: final_star[lane].label,
          rank: final_star[lane].rank
      };
    end
    run_we[0]    = lane_done[0] && !piece[0].open;
    run_we[1]    = lane_done[1] && !piece[1].open;
    run_index[0] = run_count[RUN_IDX_W-1:0];
    run_index[1] = run_count[RUN_IDX_W-1:0] + RUN_IDX_W'(run_we[0]);
    take_now     = 2'(got0) + 2'(got1);
  end

  assign alloc_take = take_q;

  // ===========================================================================
  // Running label
  // ===========================================================================
  usk_lab_star_t             v_next;
  logic                      v_poison_next;
  logic                      start_set;
  logic          [COL_W-1:0] start_next;

  always_comb begin
    v_next        = v;
    v_poison_next = v_poison;
    start_set     = 1'b0;
    start_next    = run_start;
    if (lane_work[1]) begin
      if (lane_done[1]) begin
        v_next        = piece[1].open ? final_star[1] : '{NO_LABEL, '0};
        v_poison_next = piece[1].open && poison[1];
        start_set     = 1'b1;
        start_next    = start_col[1];
      end else begin
        v_next        = has_b ? min_b : '{NO_LABEL, '0};
        v_poison_next = poison[1];
        if (lane_done[0]) begin
          start_set  = 1'b1;
          start_next = start_col[0];
        end
      end
    end else if (lane_work[0]) begin
      if (lane_done[0]) begin
        v_next        = piece[0].open ? final_star[0] : '{NO_LABEL, '0};
        v_poison_next = piece[0].open && poison[0];
        start_set     = 1'b1;
        start_next    = start_col[0];
      end else begin
        v_next        = has_a ? min_a : '{NO_LABEL, '0};
        v_poison_next = poison[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v           <= '{NO_LABEL, '0};
      v_poison    <= 1'b0;
      run_start   <= '0;
      piece_taken <= 1'b0;
      scan_seen   <= '0;
      take_q      <= '0;
    end else begin
      v           <= v_next;
      v_poison    <= v_poison_next;
      piece_taken <= taken_next;
      take_q      <= take_now;
      if (start_set) run_start <= start_next;
      if (row_begin) begin
        scan_seen <= '0;
      end else begin
        for (int lane = 0; lane < LAB_LANES; lane++) begin
          if ((takes > 2'(lane)) && event_data[lane].has_marker &&
              (event_data[lane].scan_col > scan_seen)) begin
            scan_seen <= event_data[lane].scan_col;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Row sequencing
  // ===========================================================================
  always_comb begin
    do_row_end = 1'b0;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      if ((takes > 2'(lane)) && event_data[lane].has_marker && event_data[lane].row_end) begin
        do_row_end = 1'b1;
      end
    end
  end

  assign row_begin   = (state == ST_IDLE) && event_valid[0] && row_ready;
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
      stored      <= '0;
      stored_we   <= '0;
    end else begin
      passed    <= passed + (RUN_IDX_W + 1)'(passes_total);
      run_count <= run_count + (RUN_IDX_W + 1)'(run_we[0]) + (RUN_IDX_W + 1)'(run_we[1]);
      stored_we <= run_we;
      for (int lane = 0; lane < LAB_LANES; lane++) begin
        if (stored_we[lane]) stored[stored_label[lane]] <= 1'b1;
      end
      case (state)
        ST_IDLE: begin
          if (row_begin) begin
            state     <= ST_SWEEP;
            cur_row   <= event_data[0].row;
            cur_slot  <= event_data[0].slot;
            cur_first <= event_data[0].first_row;
            cur_flush <= event_data[0].flush;
            run_count <= '0;
            passed    <= '0;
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

endmodule
