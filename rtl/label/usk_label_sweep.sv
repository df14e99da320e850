// =============================================================================
// usk_label_sweep.sv : two-lane raster sweep, merge decision and allocation
// =============================================================================

module usk_label_sweep
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Events from the input stage
    input  logic            [LAB_LANES-1:0]                     event_valid,
    output logic            [          1:0]                     event_take,
    input  usk_lab_event_t  [LAB_LANES-1:0]                     event_data,
    input  logic            [          5:0][    COL_W-1:0]      event_ahead_start,
    input  logic            [          5:0][    COL_W-1:0]      event_ahead_end,
    input  logic            [          3:0][LAB_LANES-1:0][5:0] event_ahead_pick,
    output logic                                                row_release,
    // Upper-run window
    input  logic            [          2:0]                     slot_valid,
    input  usk_lab_upper_t  [          2:0]                     slot_info,
    input  usk_lab_star_t   [          2:0]                     slot_star,
    input  logic            [          2:0][  LABEL_W-1:0]      slot_held,
    input  logic            [          4:0][    COL_W-1:0]      slot_ahead_start,
    input  logic            [          4:0][    COL_W-1:0]      slot_ahead_end,
    output logic            [          1:0]                     pass_count,
    output usk_lab_merges_t                                     decision,
    output usk_lab_merges_t                                     merge_q,
    // Upper rows and run lists
    output logic                                                parity,
    output logic                                                upper_start,
    output logic            [  RUN_IDX_W:0]                     upper_count,
    output logic            [LAB_LANES-1:0]                     run_we,
    output logic            [LAB_LANES-1:0][RUN_IDX_W-1:0]      run_index,
    output usk_lab_run_t    [LAB_LANES-1:0]                     run_entry,
    // Merges, row sequencing and allocation towards the table
    output logic            [LAB_LANES-1:0]                     merge_stored,
    output logic                                                row_done,
    input  logic                                                row_ready,
    input  logic            [          4:0]                     alloc_count,
    input  logic            [          3:0][  LABEL_W-1:0]      alloc_label,
    input  logic                                                alloc_dry,
    output logic            [          1:0]                     alloc_take,
    // Table queues full, so no merge may be decided
    input  logic                                                merge_hold,
    // Retirement and feature operations
    input  logic                                                go,
    input  logic                                                retire_empty,
    input  logic                                                end_pending,
    output logic                                                sweeping,
    output logic                                                retiring,
    output logic                                                row_swapped,
    output logic                                                ending,
    output logic                                                cur_first,
    output logic                                                cur_flush,
    output logic            [    ROW_W-1:0]                     cur_row,
    output logic            [   SLOT_W-1:0]                     cur_slot,
    output logic            [    ROW_W-1:0]                     up_row,
    output logic            [   SLOT_W-1:0]                     up_slot,
    output logic                                                row_begin,
    output logic            [          2:0]                     touch_mark,
    output usk_lab_piece_t  [LAB_LANES-1:0]                     piece_out,
    // Rank of each linked root, for the bound checker only
    output logic            [LAB_LANES-1:0][   RANK_W-1:0]      source_rank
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

  localparam int unsigned WINDOW = LAB_WINDOW;
  localparam int unsigned CANDS = WINDOW + 1;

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
  logic          [ LABELS-1:0] stored;
  logic          [        1:0] take_q;
  logic          [        1:0] take_now;
  logic          [RUN_IDX_W:0] upper_rows;
  logic                        draining;
  logic                        swapped;
  logic                        next_ready;

  assign sweeping = state == ST_SWEEP;
  assign retiring = draining;
  assign ending   = state == ST_END;

  // ===========================================================================
  // Geometry of both lanes against the window
  // ===========================================================================
  usk_run_t [LAB_LANES-1:0]             piece;
  logic     [LAB_LANES-1:0][WINDOW-1:0] left;
  logic     [LAB_LANES-1:0][WINDOW-1:0] right;
  logic     [LAB_LANES-1:0][WINDOW-1:0] covers;
  logic     [LAB_LANES-1:0][WINDOW-1:0] beyond;
  logic     [   WINDOW-1:0]             exists;
  logic     [          3:0]             left_equal;
  logic     [   WINDOW-1:0]             live;
  logic     [   WINDOW-1:0]             scan_ok;
  logic     [          1:0]             passes_total;
  logic     [          1:0]             takes;

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) piece[lane] = event_data[lane].piece;
    for (int slot = 0; slot < WINDOW; slot++) begin
      live[slot] = slot_info[slot].root != NO_LABEL;
    end
  end

  usk_label_geometry u_geometry (
      .clk              (clk),
      .rst_n            (rst_n),
      .event_data       (event_data),
      .event_ahead_start(event_ahead_start),
      .event_ahead_end  (event_ahead_end),
      .event_ahead_pick (event_ahead_pick),
      .slot_ahead_start (slot_ahead_start),
      .slot_ahead_end   (slot_ahead_end),
      .takes            (takes),
      .passes_total     (passes_total),
      .row_begin        (row_begin),
      .row_finish       (row_finish),
      .run_count        (run_count),
      .upper_count      (upper_rows),
      .passed           (passed),
      .left             (left),
      .right            (right),
      .covers           (covers),
      .beyond           (beyond),
      .exists           (exists),
      .left_equal       (left_equal),
      .scan_ok          (scan_ok)
  );

  // ===========================================================================
  // Step plan
  // ===========================================================================
  logic                 lane1_cont;
  logic                 got0;
  logic                 got1;
  logic                 taken_next;
  logic [   WINDOW-1:0] touch0;
  logic [   WINDOW-1:0] touch1;
  logic [LAB_LANES-1:0] lane_done;
  logic [LAB_LANES-1:0] lane_work;
  logic                 running_live;

  assign running_live = v.label != NO_LABEL;

  usk_label_step u_step (
      .event_valid (event_valid),
      .event_data  (event_data),
      .slot_valid  (slot_valid),
      .live        (live),
      .left        (left),
      .right       (right),
      .covers      (covers),
      .beyond      (beyond),
      .exists      (exists),
      .left_equal  (left_equal),
      .scan_ok     (scan_ok),
      .cur_first   (cur_first),
      .running_live(running_live),
      .piece_taken (piece_taken),
      .alloc_count (alloc_count),
      .take_q      (take_q),
      .alloc_dry   (alloc_dry),
      .sweeping    (sweeping),
      .go          (go),
      .merge_hold  (merge_hold),
      .takes       (takes),
      .passes_total(passes_total),
      .touch0      (touch0),
      .touch1      (touch1),
      .lane_done   (lane_done),
      .lane_work   (lane_work),
      .lane1_cont  (lane1_cont),
      .got0        (got0),
      .got1        (got1),
      .taken_next  (taken_next)
  );

  assign event_take = takes;
  assign pass_count = passes_total;
  assign touch_mark = touch0 | touch1;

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

  // A window root is read before this cycle's merges move it, and the bits
  // of both merge targets are read beside it, which keeps the merge compare
  // off the bitmap read
  logic [   WINDOW-1:0] held_bit;
  logic [LAB_LANES-1:0] target_bit;

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      target_bit[lane] = stored_bit(merge_q[lane].target, stored, stored_we, stored_label);
    end
    stored_cand[0] = stored_bit(v.label, stored, stored_we, stored_label);
    for (int slot = 0; slot < WINDOW; slot++) begin
      held_bit[slot]      = stored_bit(slot_held[slot], stored, stored_we, stored_label);
      stored_cand[slot+1] = held_bit[slot];
      for (int lane = 0; lane < LAB_LANES; lane++) begin
        if (merge_q[lane].valid && (merge_q[lane].source == slot_held[slot])) begin
          stored_cand[slot+1] = target_bit[lane];
        end
      end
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
  // which keeps the bitmap reads off the decision. The table samples a
  // merge's stored bit one cycle after merge_q, so the pick is registered
  // once more to line it up.
  always_ff @(posedge clk) begin
    stored_cand_q <= stored_cand;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      merge_stored[lane] <= |(source_pick_q[lane] & stored_cand_q);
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
      take_q      <= '0;
    end else begin
      v           <= v_next;
      v_poison    <= v_poison_next;
      piece_taken <= taken_next;
      take_q      <= take_now;
      if (start_set) run_start <= start_next;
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

  // The row's upper runs retire while the table starts its flatten and the
  // next row's upper runs are fetched, so only a row that ends a frame
  // retires before its row_done. The row_done comes three cycles after the
  // row end at the earliest, because the table logs a merge two cycles after
  // its decision. The input opens once every tally of the row has retired.
  assign row_finish  = (state == ST_WAIT) && row_ready;
  assign next_ready  = !draining && event_valid[0] && row_ready;
  assign row_begin   = ((state == ST_IDLE) || row_finish) && next_ready;
  assign upper_start = row_finish;
  assign upper_count = row_finish ? run_count : upper_rows;
  assign row_done    = state == ST_FLAT;
  assign row_release = draining && retire_empty;
  assign row_swapped = swapped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
      swapped  <= 1'b0;
    end else begin
      if (sweeping && do_row_end) draining <= 1'b1;
      else if (retire_empty) draining <= 1'b0;
      if (row_begin) swapped <= 1'b0;
      else if (row_finish) swapped <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      parity     <= 1'b0;
      upper_rows <= '0;
      run_count  <= '0;
      passed     <= '0;
      cur_row    <= '0;
      cur_slot   <= '0;
      cur_first  <= 1'b0;
      cur_flush  <= 1'b0;
      up_row     <= '0;
      up_slot    <= '0;
      stored     <= '0;
      stored_we  <= '0;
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
            up_row    <= cur_row;
            up_slot   <= cur_slot;
            run_count <= '0;
            passed    <= '0;
            stored    <= '0;
          end
        end
        ST_SWEEP: begin
          if (do_row_end) state <= ST_RETIRE;
        end
        ST_RETIRE: begin
          if (!end_pending || retire_empty) state <= ST_END;
        end
        ST_END: begin
          if (!end_pending || go) state <= ST_FLAT;
        end
        ST_FLAT: begin
          state <= ST_WAIT;
        end
        ST_WAIT: begin
          if (row_finish) begin
            state      <= ST_IDLE;
            parity     <= !parity;
            upper_rows <= run_count;
          end
          if (row_begin) begin
            state     <= ST_SWEEP;
            cur_row   <= event_data[0].row;
            cur_slot  <= event_data[0].slot;
            cur_first <= event_data[0].first_row;
            cur_flush <= event_data[0].flush;
            up_row    <= cur_row;
            up_slot   <= cur_slot;
            run_count <= '0;
            passed    <= '0;
            stored    <= '0;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
