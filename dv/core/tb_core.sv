// =============================================================================
// tb_core.sv : labeling core testbench, run stream in, records out
// =============================================================================

module tb_core;
  import usk_pkg::*;
  import core_model_pkg::*;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================
  localparam int BLANKING = 32;
  localparam int RUN_COUNT_W = $clog2(RUN_FIFO_DEPTH + 1);

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Harness
  // ===========================================================================
  usk_run_if run_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_run_if runs (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_featop_if featop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_featop_if store_op (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_eqt_if eqt (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if label_err (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_done_if done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_free_if free (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_slot_t   [      SLOTS-1:0] slot_info;
  usk_inject_t                   inject;
  logic                          table_ecc_corr;
  logic                          table_ecc_uncorr;
  logic                          store_ecc_corr;
  logic                          store_ecc_uncorr;
  logic        [RUN_COUNT_W-1:0] run_count;

  assign slots.info          = slot_info;
  assign slots.release_valid = 1'b0;
  assign slots.release_slot  = '0;
  assign inject              = '0;

  // With +store_queue the feature operations wait in an unbounded queue in
  // front of the store, so the labeler is measured without the store's
  // backpressure. Records are still checked when the queue drains.
  bit          store_queue;
  usk_featop_t op_queue      [$];
  bit          op_head_valid;
  usk_featop_t op_head;
  longint      op_queue_peak;

  assign featop.ready   = store_queue ? 1'b1 : store_op.ready;
  assign store_op.valid = store_queue ? op_head_valid : featop.valid;
  assign store_op.data  = store_queue ? op_head : featop.data;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_queue.delete();
      op_head_valid <= 1'b0;
    end else if (store_queue) begin
      if (op_head_valid && store_op.ready) void'(op_queue.pop_front());
      if (featop.valid) op_queue.push_back(featop.data);
      if (op_queue.size() > op_queue_peak) op_queue_peak = op_queue.size();
      op_head_valid <= op_queue.size() > 0;
      if (op_queue.size() > 0) op_head <= op_queue[0];
    end
  end

  usk_fifo #(
      .WIDTH($bits(usk_runbeat_t)),
      .DEPTH(RUN_FIFO_DEPTH)
  ) u_run_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (run_in.valid),
      .in_ready (run_in.ready),
      .in_data  (run_in.data),
      .out_valid(runs.valid),
      .out_ready(runs.ready),
      .out_data (runs.data),
      .count    (run_count)
  );

  usk_labeler u_labeler (
      .clk   (clk),
      .rst_n (rst_n),
      .runs  (runs),
      .featop(featop),
      .eqt   (eqt),
      .err   (label_err),
      .slots (slots)
  );

  usk_equiv_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .eqt       (eqt),
      .free      (free),
      .inject    (inject),
      .ecc_corr  (table_ecc_corr),
      .ecc_uncorr(table_ecc_uncorr)
  );

  usk_limg_if limg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if comp_err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign limg.run_ready  = 1'b1;
  assign limg.link_ready = 1'b1;
  assign limg.done_ready = 1'b1;

  usk_feature_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .featop    (store_op),
      .done      (done),
      .slots     (slots),
      .limg      (limg),
      .inject    (inject),
      .ecc_corr  (store_ecc_corr),
      .ecc_uncorr(store_ecc_uncorr)
  );

  usk_completion #(
      .ECC_SOURCES(2)
  ) u_completion (
      .clk       (clk),
      .rst_n     (rst_n),
      .ecc_corr  ({store_ecc_corr, table_ecc_corr}),
      .ecc_uncorr({store_ecc_uncorr, table_ecc_uncorr}),
      .done      (done),
      .slots     (slots),
      .rec       (rec),
      .free      (free),
      .limg      (limg),
      .err       (comp_err),
      .hist_valid(1'b0),
      .hist_ready(),
      .hist_entry('0)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  string  test_name;
  int     errors;
  string  first_error;
  bit     rate_mode;
  int     rate_from;
  int     gap_pct;
  int     rec_ready_pct;
  bit     exhaust_mode;
  longint watchdog_cycles;
  longint stall_cycles;
  longint last_progress;

  // Progress is any handshake on the run stream, featop, done or record path
  always @(posedge clk) begin
    if (!rst_n || (run_in.valid && run_in.ready) || (runs.valid && runs.ready) ||
        (featop.valid && featop.ready) || (store_op.valid && store_op.ready) ||
        (done.valid != '0 && done.ready) || (rec.valid && rec.ready))
      last_progress <= cycle;
  end

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  // Measured target missed, reported apart so that the test runner can hold
  // a listed test to the figure it is listed for
  int     misses = 0;
  bit     missed       [string];

  function automatic void miss(string figure, string msg);
    if (errors == 0) first_error = msg;
    errors++;
    misses++;
    missed[figure] = 1'b1;
    $error("tb: miss %s: %s", figure, msg);
  endfunction

  function automatic string miss_figures();
    string text = "";
    foreach (missed[figure]) text = (text == "") ? figure : {text, " ", figure};
    return text;
  endfunction

  // The merge log takes no merge between a reset and the first log swap,
  // because the first row swept after a reset has no upper runs
  logic logs_swapped;

  always @(posedge clk) begin
    if (!rst_n) logs_swapped <= 1'b0;
    else if (u_table.u_flatten.swap) logs_swapped <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && !logs_swapped && (u_table.u_flatten.append_valid != '0)) begin
      fail("merge logged before the first log swap after reset");
    end
  end

  // ===========================================================================
  // Stored flags of logged merges
  // ===========================================================================
  // The table frees a merged label after the flatten unless the merge was
  // logged as stored, so a label that a run of the same row stored must be
  // logged as stored, or the next row looks up a free label.
  bit     row_named         [int];
  int     logged_source     [$];
  bit     logged_stored     [$];
  longint stored_merges = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_named.delete();
      logged_source.delete();
      logged_stored.delete();
    end else begin
      for (int lane = 0; lane < usk_label_pkg::LAB_LANES; lane++) begin
        if (u_table.u_flatten.append_valid[lane]) begin
          logged_source.push_back(int'(u_table.u_flatten.append_source[lane]));
          logged_stored.push_back(u_table.u_flatten.append_stored[lane]);
        end
      end

      if (u_labeler.u_sweep.row_begin) begin
        foreach (logged_source[index]) begin
          if (logged_stored[index]) stored_merges++;
          if (row_named.exists(logged_source[index]) && !logged_stored[index])
            fail($sformatf(
                 "merge of label %0d logged unstored, but its row stored it", logged_source[index]
                 ));
        end
        row_named.delete();
        logged_source.delete();
        logged_stored.delete();
      end

      for (int lane = 0; lane < usk_label_pkg::LAB_LANES; lane++) begin
        if (u_labeler.u_sweep.run_we[lane])
          row_named[int'(u_labeler.u_sweep.run_entry[lane].label)] = 1'b1;
      end
    end
  end

  // Merged labels that the table has released and not yet handed out again
  bit released[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      released.delete();
    end else begin
      for (int lane = 0; lane < usk_label_pkg::LAB_LANES; lane++) begin
        if (eqt.root_req[lane] && released.exists(int'(eqt.root_label[lane])))
          fail($sformatf(
               "root lookup of label %0d, which the table has released", eqt.root_label[lane]));
      end

      if (u_labeler.u_sweep.got0) released.delete(int'(u_labeler.u_sweep.fresh_label[0]));
      if (u_labeler.u_sweep.got1) released.delete(int'(u_labeler.u_sweep.fresh_label[1]));
      for (int lane = 0; lane < usk_label_pkg::LAB_LANES; lane++) begin
        if (u_table.u_free.merged_valid[lane])
          released[int'(u_table.u_free.merged_label[lane])] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Flatten merges against the retirement of their row
  // ===========================================================================
  // A tally names its upper run's root as of the row before, so no merge of
  // the row just swept may reach the store while that row still retires.
  // The window is open once the table has started the flatten of the row
  // handed over last, while the labeler still waits for row_ready and the
  // row still retires.
  bit     swept_flat;
  longint window_cycles;
  longint window_full_cycles;
  longint window_merges;
  bit     need_window;

  // ===========================================================================
  // Run stream driver
  // ===========================================================================
  typedef struct {
    usk_runbeat_t data;
    longint       due;
  } timed_xfer_t;

  timed_xfer_t feed         [$];
  longint      row_due;
  longint      max_lag;
  longint      input_stalls;
  longint      xfers_sent;
  longint      pace_offset;
  bit          last_paced;

  bit          trace;

  function automatic void show_xfer(usk_runbeat_t t);
    string text;
    text = $sformatf(
        "[%0d] row %0d slot %0d scan %0d%s%s%s%s",
        cycle,
        t.row,
        t.slot,
        t.scan_col,
        t.first_row ? " first" : "",
        t.last_row ? " last" : "",
        t.flush ? " flush" : "",
        t.row_end ? " end" : ""
    );
    for (int i = 0; i < RUN_LANES; i++)
    if (t.run[i].valid)
      text = {
        text,
        $sformatf(
            " run %0d..%0d%s%s q %0d/%0d/%0d/%0d",
            t.run[i].x_start,
            t.run[i].x_end,
            t.run[i].head ? " head" : "",
            t.run[i].open ? " open" : "",
            t.run[i].q1,
            t.run[i].q2,
            t.run[i].q3,
            t.run[i].qd
        )
      };
    for (int i = 0; i < RUN_LANES; i++)
    if (t.tally[i].valid) text = {text, $sformatf(" tally %0d/%0d", t.tally[i].q1, t.tally[i].q2)};
    $display("%s", text);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      run_in.valid <= 1'b0;
      run_in.data  <= '0;
    end else begin
      bit hold;
      hold = run_in.valid && !run_in.ready;
      if (run_in.valid && run_in.ready) begin
        if (trace) show_xfer(run_in.data);
        if (feed[0].due > 0 && cycle - feed[0].due - pace_offset > max_lag)
          max_lag = cycle - feed[0].due - pace_offset;
        last_paced = feed[0].due > 0;
        void'(feed.pop_front());
        xfers_sent++;
      end
      // Paced rows behind unpaced ones start their schedule on arrival
      if (feed.size() > 0 && feed[0].due > 0 && !last_paced && cycle > feed[0].due + pace_offset)
        pace_offset = cycle - feed[0].due;
      if (hold) begin
        if (!rate_mode || feed[0].due > 0) input_stalls++;
      end else if (feed.size() > 0 && feed[0].due + pace_offset <= cycle + 1 && $urandom_range(
              99
          ) >= gap_pct) begin
        run_in.valid <= 1'b1;
        run_in.data  <= feed[0].data;
      end else begin
        run_in.valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Frames in flight, one per slot
  // ===========================================================================
  logic         [REC_BITS-1:0] expected_recs           [SLOTS] [$];
  usk_end_rec_t                expected_end            [SLOTS];
  core_frame                   slot_frame              [SLOTS];
  bit                          slot_busy               [SLOTS];
  longint                      done_area               [SLOTS];
  longint                      done_count              [SLOTS];
  longint                      rec_area                [SLOTS];
  longint                      rec_count               [SLOTS];
  longint                      rec_overflowed          [SLOTS];
  bit                          done_checked            [SLOTS];
  int                          exhaust_row             [SLOTS];
  int                          frames_sent;
  int                          frames_done;
  int                          next_slot;
  int                          next_seq;
  bit                          tail_flushed;
  core_frame                   newest;
  enc_opts_t                   enc_opts;
  longint                      records_seen;

  // Two-lane events: two merges into one root in a clock, a current run
  // pair sharing an upper run, two pieces in a clock, and a lane-0 merge of
  // the root that lane 1 asks for in the same clock
  longint                      same_root_pairs;
  longint                      shared_uppers;
  longint                      piece_pairs;
  longint                      lane_forwards;
  longint                      flatten_began;
  longint                      flatten_entries;
  longint                      flatten_longest;
  longint                      flatten_longest_entries;
  bit                          need_lanes;
  longint                      max_input_stalls;
  bit                          probe_rows;

  // Set by a case that breaks the tally rule on purpose, so the labeler's
  // checker must have caught it
  bit                          tally_rule_broken;

  // Stall statistics per row at the labeler input
  int                          label_row;
  longint                      row_stall               [int];
  longint                      row_store_wait          [int];
  longint                      row_flatten             [int];
  bit                          row_paced               [int];
  string                       row_text                [int];
  int                          rows_queued;
  longint                      max_fifo;
  longint                      newest_windows;

  task automatic push_row(core_frame f, int y, bit flush, int flush_index);
    xfer_t  row_xfers[$];
    longint windows;
    int     beats;
    bit     paced;
    beats   = (f.width + 3) / 4;
    windows = encode_row(f, y, flush, flush_index, enc_opts, row_xfers);
    paced   = rate_mode && (flush || y >= rate_from);
    if (paced && row_due < cycle + 2) row_due = cycle + 2;
    foreach (row_xfers[i]) begin
      timed_xfer_t t;
      t.data = row_xfers[i].data;
      t.due  = paced ? row_due + row_xfers[i].beat : 0;
      feed.push_back(t);
    end
    if (paced) row_due += beats + BLANKING;
    row_paced[rows_queued] = paced || !rate_mode;
    row_text[rows_queued] = flush ? $sformatf("%s flush %0d", f.name, flush_index) :
        $sformatf("%s row %0d", f.name, y);
    rows_queued++;
    if (!flush) newest_windows += windows;
  endtask

  task automatic push_flush(core_frame f, int count);
    for (int i = 0; i < count; i++) push_row(f, 0, 1'b1, i);
  endtask

  // A free slot, injecting a row behind the newest frame while none is free
  task automatic take_slot(output int slot);
    forever begin
      for (int i = 0; i < SLOTS; i++) begin
        int s = (next_slot + i) % SLOTS;
        if (!slot_busy[s]) begin
          slot      = s;
          next_slot = (s + 1) % SLOTS;
          return;
        end
      end
      if (newest != null && !tail_flushed) begin
        push_flush(newest, FLUSH_ROWS);
        tail_flushed = 1'b1;
      end
      @(posedge clk);
    end
  endtask

  task automatic send_frame(core_frame f);
    int           slot;
    comp_t        comps   [$];
    usk_slot_t    info;
    usk_end_rec_t end_rec;
    int           kept;
    int           dropped;
    take_slot(slot);
    f.slot = slot;
    f.seq  = next_seq++;
    f.cam  = f.seq % CAMERAS;
    f.set  = f.seq % SETS;

    label_frame(f, comps);
    expected_recs[slot].delete();
    kept    = 0;
    dropped = 0;
    foreach (comps[i]) begin
      if (filtered_out(comps[i], f)) begin
        dropped++;
      end else begin
        expected_recs[slot].push_back(make_record(comps[i], f));
        kept++;
      end
    end
    end_rec                = '0;
    end_rec.flags.kind     = KIND_FRAME_END;
    end_rec.records        = 24'(kept);
    end_rec.camera         = 8'(f.cam);
    end_rec.set            = 8'(f.set);
    end_rec.seq            = 16'(f.seq);
    end_rec.width          = 14'(f.width);
    end_rec.height         = 14'(f.height);
    end_rec.last_row       = 13'(f.height - 1);
    end_rec.components     = 27'(comps.size());
    end_rec.filtered       = 27'(dropped);
    end_rec.fg_pixels      = 27'(f.count_fg());
    expected_end[slot]     = end_rec;

    info                   = '0;
    info.busy              = 1'b1;
    info.tag.cam           = CAM_W'(f.cam);
    info.tag.set           = SET_W'(f.set);
    info.tag.slot          = SLOT_W'(slot);
    info.tag.seq           = SEQ_W'(f.seq);
    info.ctx.width         = DIM_W'(f.width);
    info.ctx.height        = HEIGHT_W'(f.height);
    info.ctx.area_min      = AREA_W'(f.area_min);
    info.ctx.area_max      = AREA_W'(f.area_max);
    info.ctx.border_remove = f.border_remove;
    slot_info[slot]        = info;
    slot_frame[slot]       = f;
    slot_busy[slot]        = 1'b1;
    done_area[slot]        = 0;
    done_count[slot]       = 0;
    rec_area[slot]         = 0;
    rec_count[slot]        = 0;
    rec_overflowed[slot]   = 0;
    done_checked[slot]     = 1'b0;
    exhaust_row[slot]      = -1;
    frames_sent++;

    newest_windows = 0;
    for (int y = 0; y < f.height; y++) push_row(f, y, 1'b0, 0);
    if (newest_windows != frame_windows(f))
      $fatal(
          1,
          "run model counted %0d windows in %s, want %0d",
          newest_windows,
          f.name,
          frame_windows(
              f
          )
      );
    newest       = f;
    tail_flushed = 1'b0;
    if (f.gap_rows > 0) begin
      push_flush(f, f.gap_rows);
      tail_flushed = 1'b1;
    end
  endtask

  task automatic send_frames(core_frame list[$]);
    foreach (list[i]) send_frame(list[i]);
    if (!tail_flushed) begin
      push_flush(newest, FLUSH_ROWS);
      tail_flushed = 1'b1;
    end
  endtask

  task automatic wait_done();
    while (frames_done < frames_sent || feed.size() > 0) @(posedge clk);
    repeat (200) @(posedge clk);
  endtask

  // ===========================================================================
  // Rightmost-run table errors
  // ===========================================================================
  // With +test=watch the testbench arms injections into the labeler's
  // rightmost-run reads, one at a time. A double-bit error poisons the
  // component whose upper run was read, found here by flood fill from that
  // run in the frame, and every component must still come out once.
  bit          watch_mode;
  bit          watch_full_mode;
  bit          watch_injecting;
  usk_inject_t mark_inject;
  int          mark_singles;
  int          mark_doubles;
  int          mark_corrected;
  int          mark_detected;
  int          mark_lost;
  int          mark_logged;
  int          mark_poisoned;
  int          mark_filtered;
  int          watch_closes;
  int          end_corrected;
  int          end_uncorrected;
  int          watch_leaves;
  int          watch_cancels;

  function automatic int find_component(int slot, int x0, int y0, output longint area);
    core_frame f = slot_frame[slot];
    bit        seen                 [];
    int        todo                 [$ ];
    longint    sum_x;
    longint    sum_y;
    int        x_min;
    int        x_max;
    int        y_min;
    int        y_max;
    area = 0;
    if (!f.pixel(x0, y0)) return -1;
    seen  = new[f.width * f.height];
    sum_x = 0;
    sum_y = 0;
    x_min = x0;
    x_max = x0;
    y_min = y0;
    y_max = y0;
    todo.push_back(y0 * f.width + x0);
    seen[y0*f.width+x0] = 1'b1;
    while (todo.size() > 0) begin
      int i = todo.pop_front();
      int x = i % f.width;
      int y = i / f.width;
      area++;
      sum_x += x;
      sum_y += y;
      if (x < x_min) x_min = x;
      if (x > x_max) x_max = x;
      if (y < y_min) y_min = y;
      if (y > y_max) y_max = y;
      for (int dy = -1; dy <= 1; dy++) begin
        for (int dx = -1; dx <= 1; dx++) begin
          if (f.pixel(x + dx, y + dy) && !seen[(y+dy)*f.width+x+dx]) begin
            seen[(y+dy)*f.width+x+dx] = 1'b1;
            todo.push_back((y + dy) * f.width + x + dx);
          end
        end
      end
    end
    for (int k = 0; k < expected_recs[slot].size(); k++) begin
      usk_comp_rec_t r = expected_recs[slot][k];
      if (r.area == area && r.x_min == x_min && r.x_max == x_max && r.y_min == y_min &&
          r.y_max == y_max && r.sum_x == sum_x && r.sum_y == sum_y)
        return k;
    end
    return -1;
  endfunction

  function automatic void poison_component(int slot, int x0, int y0);
    core_frame     f = slot_frame[slot];
    longint        area;
    int            k;
    usk_comp_rec_t r;
    if (!f.pixel(x0, y0)) begin
      fail($sformatf("%s: lost mark on background at %0d,%0d", f.name, x0, y0));
      return;
    end
    k = find_component(slot, x0, y0, area);
    if (k < 0) begin
      mark_filtered++;
      return;
    end
    r = expected_recs[slot][k];
    if (!r.flags.poisoned) mark_poisoned++;
    r.flags.poisoned       = 1'b1;
    expected_recs[slot][k] = r;
  endfunction

  always @(posedge clk) begin
    if (rst_n && (watch_mode || watch_full_mode)) begin
      if (u_labeler.u_upper.last_ecc_corr) mark_corrected++;
      mark_detected += int'(u_labeler.u_upper.last_ecc_uncorr);
      for (int lane = 0; lane < 2; lane++) begin
        if (u_labeler.u_upper.stage_valid[5][lane] && u_labeler.u_upper.mark_lost[lane]) begin
          mark_lost++;
          poison_component(int'(u_labeler.up_slot),
                           int'(u_labeler.u_upper.stage_run[5][lane].x_start),
                           int'(u_labeler.up_row));
        end
      end
      if (watch_mode && u_labeler.u_retire.watch_full != '0) fail("watch list full");
      watch_closes += $countones(u_labeler.u_retire.u_watch.close_valid);
      watch_leaves += $countones(u_labeler.u_retire.u_watch.leaves);
      for (int index = 0; index < 8; index++) begin
        if (u_labeler.u_retire.u_watch.entry[index].valid &&
            u_labeler.u_retire.u_watch.closed[index])
          watch_cancels++;
      end
    end
  end

  // One injection at a time, disarmed when its ECC event shows
  task automatic drive_mark_injections();
    int unsigned code_w = secded_code_w(usk_label_pkg::RUN_IDX_W);
    mark_inject = '0;
    while (watch_mode) begin
      repeat ($urandom_range(40, 120)) @(posedge clk);
      if (!watch_injecting) break;
      mark_inject.mem = MEM_MARK;
      mark_inject.double_bit = $urandom_range(0, 3) != 0;
      mark_inject.bit_a = 10'($urandom_range(0, code_w - 1));
      mark_inject.bit_b = 10'((int'(mark_inject.bit_a) + $urandom_range(1, code_w - 1)) % code_w);
      mark_inject.arm = 1'b1;
      @(posedge clk);
      while (watch_injecting && !u_labeler.u_upper.last_ecc_corr &&
             !u_labeler.u_upper.last_ecc_uncorr) begin
        @(posedge clk);
      end
      if (u_labeler.u_upper.last_ecc_corr || u_labeler.u_upper.last_ecc_uncorr) begin
        if (mark_inject.double_bit) mark_doubles++;
        else mark_singles++;
      end
      mark_inject.arm = 1'b0;
    end
  endtask

  // ===========================================================================
  // Error queue
  // ===========================================================================
  // With +test=ecc_queue the testbench forces the labeler's error counts in
  // one frame: two errors of one memory back to back, every kind in one
  // clock, and a flood that overruns the queue. A model of the four-word
  // queue gives the entries and losses to expect.
  localparam int ERRQ_DEPTH = 4;
  localparam int ERR_KINDS = MEMS + 1;

  typedef struct {
    int       count[ERR_KINDS];
    usk_tag_t tag;
  } queue_word_t;

  bit                                      queue_mode;
  core_frame                               queue_frame;
  logic        [MEMS-1:0][ECC_EVENT_W-1:0] forced_double;
  logic        [     1:0]                  forced_watch;
  queue_word_t                             model_words   [$];
  usk_err_t                                expected_log  [$];
  longint                                  model_lost;
  longint                                  seen_lost;
  longint                                  queue_entries;
  int                                      table_burst;
  int                                      burst_seen;

  function automatic usk_err_t queue_entry(int kind, usk_tag_t tag);
    usk_err_t e;
    e.code   = (kind == MEMS) ? ERR_WATCH_FULL : ERR_ECC_DOUBLE;
    e.cam    = tag.cam;
    e.seq    = tag.seq;
    e.detail = (kind == MEMS) ? 16'd0 : 16'(kind);
    return e;
  endfunction

  always @(posedge clk) begin
    if (rst_n && queue_mode) begin
      queue_word_t arrival;
      int          total;
      if (model_words.size() > 0 && !u_labeler.u_ops.u_errq.exhaust) begin
        int kind;
        int left;
        kind = 0;
        while (model_words[0].count[kind] == 0) kind++;
        expected_log.push_back(queue_entry(kind, model_words[0].tag));
        model_words[0].count[kind]--;
        left = 0;
        foreach (model_words[0].count[k]) left += model_words[0].count[k];
        if (left == 0) void'(model_words.pop_front());
      end
      total = 0;
      for (int m = 0; m < MEMS; m++) begin
        arrival.count[m] = int'(u_labeler.u_ops.u_errq.ecc_double[m]);
        total += arrival.count[m];
      end
      arrival.count[MEMS] = int'(u_labeler.u_ops.u_errq.watch_full);
      total += arrival.count[MEMS];
      arrival.tag = slot_info[queue_frame.slot].tag;
      if (total > 0) begin
        if (model_words.size() < ERRQ_DEPTH) model_words.push_back(arrival);
        else model_lost += total;
      end
      seen_lost += longint'(u_labeler.err_lost);
      if (int'(u_labeler.u_ops.u_errq.ecc_double[MEM_EQUIV]) > burst_seen)
        burst_seen = int'(u_labeler.u_ops.u_errq.ecc_double[MEM_EQUIV]);
    end
  end

  task automatic force_errors(int repeats, int memory_counts[MEMS], int watch);
    repeat (repeats) begin
      for (int m = 0; m < MEMS; m++) forced_double[m] = ECC_EVENT_W'(memory_counts[m]);
      forced_watch = 2'(watch);
      @(negedge clk);
    end
    forced_double = '0;
    forced_watch  = '0;
  endtask

  task automatic drive_queue_errors();
    int counts[MEMS];
    forced_double = '0;
    forced_watch  = '0;
    @(negedge clk);
    force u_labeler.ecc_double = forced_double;
    force u_labeler.watch_full = forced_watch;
    while (!(frames_sent > 0 && slot_busy[queue_frame.slot] &&
             u_labeler.cur_slot == SLOT_W'(queue_frame.slot) && u_labeler.cur_row >= 10))
      @(negedge clk);

    // Two errors of the table's first codeword in consecutive clocks
    counts = '{1, 0, 0, 0, 0, 0};
    force_errors(2, counts, 0);
    repeat (30) @(negedge clk);

    // Every kind in one clock, two of some
    counts = '{2, 1, 1, 0, 1, 2};
    force_errors(1, counts, 2);
    repeat (30) @(negedge clk);

    // Five errors a clock for eight clocks overrun the queue
    counts = '{0, 0, 3, 0, 2, 0};
    force_errors(8, counts, 0);
    repeat (100) @(negedge clk);
    release u_labeler.ecc_double;
    release u_labeler.watch_full;

    // Both codewords of every live table read fail in one cycle, so each
    // memory counts as many errors as there are live reads
    while ($countones(u_table.read_live) < 2) @(negedge clk);
    table_burst = $countones(u_table.read_live);
    force u_table.read_double = '1;
    @(negedge clk);
    release u_table.read_double;
    repeat (100) @(negedge clk);
    if (u_labeler.cur_slot != SLOT_W'(queue_frame.slot))
      fail("the frame ended before the forced errors were logged");
  endtask

  // ===========================================================================
  // Full watch list
  // ===========================================================================
  // With +test=watch_full every rightmost-run read of the row below nine bars
  // gets a double-bit error, so nine roots need the eight-entry watch list
  // at once. The ninth is dropped: its record and its component are missing
  // from the frame, and its label must never come back.
  typedef struct {
    int slot;
    int x;
    int y;
  } mark_site_t;

  logic       mark_window;
  core_frame  bars_frame;
  mark_site_t lost_sites    [$];
  int         watch_joins;
  int         full_seen;
  int         full_logged;
  int         dropped_labels[$];

  // Rightmost-run reads for the bars on row 3 of the first frame
  assign mark_window = watch_full_mode && (u_labeler.up_row == ROW_W'(3)) &&
      slot_info[u_labeler.up_slot].busy && (slot_info[u_labeler.up_slot].tag.seq == '0);

  // The dropped root's component gives no record, no completion and no label
  function automatic void drop_component(mark_site_t site);
    longint area;
    int     k;
    k = find_component(site.slot, site.x, site.y, area);
    if (k < 0) begin
      fail($sformatf("dropped root at %0d,%0d matches no expected record", site.x, site.y));
      return;
    end
    expected_recs[site.slot].delete(k);
    expected_end[site.slot].records--;
    expected_end[site.slot].components--;
    expected_end[site.slot].fg_pixels -= 27'(area);
  endfunction

  always @(posedge clk) begin
    if (rst_n && watch_full_mode) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (u_labeler.u_upper.stage_valid[5][lane] && u_labeler.u_upper.mark_lost[lane])
          lost_sites.push_back('{int'(u_labeler.up_slot),
                               int'(u_labeler.u_upper.stage_run[5][lane].x_start),
                               int'(u_labeler.up_row)});
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (u_labeler.u_retire.u_watch.watch_valid[lane]) begin
          mark_site_t site;
          watch_joins++;
          if (lost_sites.size() == 0) begin
            fail("watch list join without a lost mark");
          end else begin
            site = lost_sites.pop_front();
            if (u_labeler.u_retire.u_watch.join_new[lane] &&
                !u_labeler.u_retire.u_watch.join_ok[lane]) begin
              dropped_labels.push_back(int'(u_labeler.u_retire.u_watch.watch_root[lane]));
              drop_component(site);
            end
          end
        end
      end
      full_seen += int'(u_labeler.u_retire.watch_full);
    end
  end

  // ===========================================================================
  // Record sink and checks
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) rec.ready <= 1'b0;
    else rec.ready <= ($urandom_range(99) < rec_ready_pct);
  end

  function automatic void check_component(int slot, usk_comp_rec_t got);
    int    best;
    int    best_score;
    string diff;
    for (int i = 0; i < expected_recs[slot].size(); i++) begin
      if (expected_recs[slot][i] == got) begin
        expected_recs[slot].delete(i);
        return;
      end
    end
    best       = -1;
    best_score = -1;
    for (int i = 0; i < expected_recs[slot].size(); i++) begin
      usk_comp_rec_t want = expected_recs[slot][i];
      int score = (want.x_min == got.x_min) + (want.y_min == got.y_min) +
          (want.x_max == got.x_max) + (want.y_max == got.y_max) + (want.area == got.area);
      if (score > best_score) begin
        best_score = score;
        best       = i;
      end
    end
    if (best < 0) begin
      fail($sformatf("%s: unexpected record %s", slot_frame[slot].name, record_text(got)));
    end else begin
      diff = record_diff(got, expected_recs[slot][best]);
      fail($sformatf(
           "%s: record %s matches none, nearest differs in (seen/want)%s",
           slot_frame[slot].name,
           record_text(
               got
           ),
           diff
           ));
    end
  endfunction

  function automatic void check_frame_end(int slot, usk_end_rec_t got);
    usk_end_rec_t want;
    string        diff;
    core_frame    f = slot_frame[slot];
    want = expected_end[slot];
    if (exhaust_mode) begin
      // Which runs lose their label is the design's choice, so only the
      // totals are exact here
      want.records    = 24'(rec_count[slot]);
      want.components = 27'(rec_count[slot]) + got.filtered;
      want.filtered   = got.filtered;
      want.unlabeled  = got.unlabeled;
      want.status[1]  = got.status[1];
      if (got.unlabeled == 0)
        fail($sformatf("%s: the frame did not run out of labels (build with USK_LABELS=64)", f.name
             ));
      if (longint'(got.unlabeled) > 0 && !got.status[1])
        fail($sformatf("%s: unlabeled pixels but overflowed status clear", f.name));
      if (rec_area[slot] + got.unlabeled != want.fg_pixels && got.filtered == 0)
        fail($sformatf(
             "%s: record areas %0d + unlabeled %0d != foreground %0d",
             f.name,
             rec_area[slot],
             got.unlabeled,
             want.fg_pixels
             ));
      $display("%s: %0d records (%0d flagged overflowed), unlabeled %0d, status %04h", f.name,
               rec_count[slot], rec_overflowed[slot], got.unlabeled, got.status);
    end else if (expected_recs[slot].size() > 0) begin
      fail($sformatf(
           "%s: frame end with %0d records missing, first %s",
           f.name,
           expected_recs[slot].size(),
           record_text(
               expected_recs[slot][0]
           )
           ));
    end
    if (!done_checked[slot]) fail($sformatf("%s: frame-end record before its frame end", f.name));
    diff = "";
    if (got.flags != want.flags)
      diff = {diff, $sformatf(" flags %02h/%02h", got.flags, want.flags)};
    if (got.reserved_flags != 0) diff = {diff, " reserved"};
    if (got.records != want.records)
      diff = {diff, $sformatf(" records %0d/%0d", got.records, want.records)};
    if (got.camera != want.camera)
      diff = {diff, $sformatf(" camera %0d/%0d", got.camera, want.camera)};
    if (got.set != want.set) diff = {diff, $sformatf(" set %0d/%0d", got.set, want.set)};
    if (got.seq != want.seq) diff = {diff, $sformatf(" seq %0d/%0d", got.seq, want.seq)};
    if (got.status != want.status)
      diff = {diff, $sformatf(" status %04h/%04h", got.status, want.status)};
    if (got.width != want.width) diff = {diff, $sformatf(" width %0d/%0d", got.width, want.width)};
    if (got.height != want.height)
      diff = {diff, $sformatf(" height %0d/%0d", got.height, want.height)};
    if (got.last_row != want.last_row)
      diff = {diff, $sformatf(" last_row %0d/%0d", got.last_row, want.last_row)};
    if (got.components != want.components)
      diff = {diff, $sformatf(" components %0d/%0d", got.components, want.components)};
    if (got.filtered != want.filtered)
      diff = {diff, $sformatf(" filtered %0d/%0d", got.filtered, want.filtered)};
    if (got.fg_pixels != want.fg_pixels)
      diff = {diff, $sformatf(" fg_pixels %0d/%0d", got.fg_pixels, want.fg_pixels)};
    if (got.unlabeled != want.unlabeled)
      diff = {diff, $sformatf(" unlabeled %0d/%0d", got.unlabeled, want.unlabeled)};
    if (watch_mode || watch_full_mode || queue_mode) begin
      end_corrected += got.ecc_corrected;
      end_uncorrected += got.ecc_uncorrected;
    end else if (got.ecc_corrected != 0 || got.ecc_uncorrected != 0) begin
      diff = {diff, " ecc counts"};
    end
    if (got.reserved != 0) diff = {diff, " reserved bits"};
    if (diff != "") fail($sformatf("%s: frame-end record differs in (seen/want)%s", f.name, diff));
  endfunction

  always @(posedge clk) begin
    if (rst_n && rec.valid && rec.ready) begin
      usk_rec_entry_t e;
      int             s;
      e = rec.data;
      s = int'(e.slot);
      records_seen++;
      if (!slot_busy[s]) begin
        fail($sformatf("record for idle slot %0d", s));
      end else begin
        if (e.cam != slot_info[s].tag.cam || e.seq != slot_info[s].tag.seq)
          fail($sformatf(
               "%s: entry camera %0d seq %0d, want %0d %0d",
               slot_frame[s].name,
               e.cam,
               e.seq,
               slot_info[s].tag.cam,
               slot_info[s].tag.seq
               ));
        if (e.kind == ENTRY_COMPONENT) begin
          usk_comp_rec_t r;
          r = e.data;
          rec_count[s]++;
          rec_area[s] += r.area;
          if (exhaust_mode) begin
            rec_overflowed[s] += r.flags.overflowed;
            // A component still open when the first run went unlabeled
            if (exhaust_row[s] >= 0 && int'(r.y_max) > exhaust_row[s] && !r.flags.overflowed)
              fail($sformatf(
                   "%s: record ending on row %0d after exhaustion on row %0d lacks the overflowed flag",
                   slot_frame[s].name,
                   r.y_max,
                   exhaust_row[s]
                   ));
            if (r.flags.kind != KIND_COMPONENT || r.area == 0)
              fail($sformatf("%s: bad record %s", slot_frame[s].name, record_text(r)));
          end else begin
            check_component(s, r);
          end
        end else if (e.kind == ENTRY_FRAME_END) begin
          check_frame_end(s, usk_end_rec_t'(e.data));
          slot_busy[s] = 1'b0;
          slot_info[s].busy <= 1'b0;
          frames_done++;
        end else begin
          fail($sformatf("entry kind %0d", e.kind));
        end
      end
    end
  end

  // A root comes back once per allocation. Labels merged away return
  // inside the table, so only a second release is caught here.
  bit     label_out  [LABELS];
  // New labels per feature-store bank (label bits 2:0)
  longint bank_allocs[     8];
  longint frees_seen;
  longint dones_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < int'(eqt.alloc_take); i++) begin
        foreach (dropped_labels[d])
        if (int'(eqt.alloc_label[i]) == dropped_labels[d])
          fail($sformatf("dropped label %0d allocated again", dropped_labels[d]));
        label_out[eqt.alloc_label[i]] = 1'b1;
        bank_allocs[eqt.alloc_label[i][2:0]]++;
      end
      // Lanes are independent, and one ready takes both
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (free.valid[lane] && free.ready) begin
          logic [LABEL_W-1:0] l;
          l = free.label[lane];
          if (!label_out[l]) fail($sformatf("label %0d released twice", l));
          foreach (dropped_labels[d])
          if (int'(l) == dropped_labels[d])
            fail($sformatf("dropped label %0d released", dropped_labels[d]));
          label_out[l] = 1'b0;
          frees_seen++;
        end
      end
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (done.valid[lane] && done.ready && !done.data[lane].frame_end) dones_seen++;
      end
    end
  end

  // Done lanes fill from lane 0, and a frame end goes alone
  always @(posedge clk) begin
    if (rst_n && done.valid != '0) begin
      if (done.valid[1] && !done.valid[0]) fail("done in lane 1 without lane 0");
      if (done.valid[0] && done.data[0].frame_end && done.valid[1])
        fail("frame end shares its done transfer");
      if (done.valid[1] && done.data[1].frame_end) fail("frame end in done lane 1");
    end
  end

  // Sum of areas of every component, kept or filtered, at the frame end,
  // taking the done lanes in stream order
  always @(posedge clk) begin
    if (rst_n && done.ready) begin
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (done.valid[lane]) begin
          usk_done_t d;
          int        s;
          d = done.data[lane];
          s = int'(d.slot);
          if (!slot_busy[s]) begin
            fail($sformatf("done for idle slot %0d", s));
          end else if (!d.frame_end) begin
            done_area[s] += d.feat.area;
            done_count[s]++;
          end else begin
            longint fg;
            fg = expected_end[s].fg_pixels;
            if (done_area[s] + d.end_info.unlabeled != fg)
              fail($sformatf(
                   "%s: component areas %0d + unlabeled %0d != foreground %0d",
                   slot_frame[s].name,
                   done_area[s],
                   d.end_info.unlabeled,
                   fg
                   ));
            if (!exhaust_mode && done_count[s] != expected_end[s].components)
              fail($sformatf(
                   "%s: %0d components done, want %0d",
                   slot_frame[s].name,
                   done_count[s],
                   expected_end[s].components
                   ));
            done_checked[s] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (label_err.valid && label_err.err.code == ERR_EXHAUSTED) begin
        for (int i = 0; i < SLOTS; i++)
        if (slot_busy[i] && slot_info[i].tag.seq == label_err.err.seq) begin
          if (exhaust_row[i] < 0) exhaust_row[i] = int'(label_err.err.detail);
          // The context unit marks the slot, as usk_top wires it
          slot_info[i].status.overflowed = 1'b1;
        end
      end
      if (label_err.valid && queue_mode) begin
        queue_entries++;
        if (expected_log.size() == 0) fail($sformatf("unexpected labeler error %p", label_err.err));
        else if (label_err.err != expected_log[0])
          fail($sformatf("labeler error %p, expected %p", label_err.err, expected_log[0]));
        if (expected_log.size() > 0) void'(expected_log.pop_front());
      end else if (label_err.valid && watch_full_mode) begin
        if (label_err.err.cam != CAM_W'(bars_frame.cam) ||
            label_err.err.seq != SEQ_W'(bars_frame.seq))
          fail($sformatf("labeler error %p not tagged with the bars frame", label_err.err));
        if (label_err.err.code == ERR_ECC_DOUBLE && label_err.err.detail == 16'(MEM_MARK))
          mark_logged++;
        else if (label_err.err.code == ERR_WATCH_FULL && label_err.err.detail == 0) full_logged++;
        else
          fail($sformatf(
               "labeler error code %0d detail %0d", label_err.err.code, label_err.err.detail));
      end else if (label_err.valid) begin
        if (watch_mode && label_err.err.code == ERR_ECC_DOUBLE &&
            label_err.err.detail == 16'(MEM_MARK))
          mark_logged++;
        else if (!exhaust_mode || label_err.err.code != ERR_EXHAUSTED)
          fail($sformatf(
               "labeler error code %0d detail %0d", label_err.err.code, label_err.err.detail));
      end
      // The table also counts the rightmost-run table's events
      if ((!watch_mode && !watch_full_mode && !queue_mode && (table_ecc_corr || table_ecc_uncorr)) ||
          store_ecc_corr || store_ecc_uncorr)
        fail($sformatf(
             "ECC event without injection: table %b%b store %b%b, labeler on %s",
             table_ecc_corr,
             table_ecc_uncorr,
             store_ecc_corr,
             store_ecc_uncorr,
             row_text.exists(
                 label_row
             ) ? row_text[label_row] : "?"
             ));
      if (u_labeler.u_sweep.decision[0].valid && u_labeler.u_sweep.decision[1].valid &&
          u_labeler.u_sweep.decision[0].target == u_labeler.u_sweep.decision[1].target)
        same_root_pairs++;
      if (u_labeler.u_sweep.lane_work == 2'b11 &&
          (u_labeler.u_sweep.touch0 & u_labeler.u_sweep.touch1) != 0)
        shared_uppers++;
      if (u_labeler.u_sweep.lane_done == 2'b11) piece_pairs++;
      if (eqt.link_req[1] && u_labeler.u_sweep.decision[0].valid &&
          u_labeler.u_sweep.decision[0].source == eqt.link_label[1])
        lane_forwards++;
      if (u_table.u_flatten.start) begin
        flatten_began   = cycle;
        flatten_entries = u_table.u_flatten.count_cur;
      end
      if (u_table.u_flatten.finish && cycle - flatten_began > flatten_longest) begin
        flatten_longest         = cycle - flatten_began;
        flatten_longest_entries = flatten_entries;
      end
      if (runs.valid && !runs.ready) row_stall[label_row]++;
      if (featop.valid && !featop.ready) row_store_wait[label_row]++;
      if (!eqt.row_ready) row_flatten[label_row]++;
      if (runs.valid && runs.ready && runs.data.row_end) label_row++;
      if (run_count > max_fifo) max_fifo = run_count;
    end
  end

  // ===========================================================================
  // Merge sets seen at the table port
  // ===========================================================================
  // The merges of each row are replayed here into the four owner cases of
  // the labeling plan, with set heights and forward pointers. A lookup on the
  // next row then counts the forward hops from its label's set to the root's
  // set. A union of two sets of equal height may forward either, so two
  // copies run, one keeping the loser's set and one the winner's, and a hop
  // count is taken as the lesser of the two. The sweep folds a chain of one
  // clock into merges to the last winner, so two merges of one clock that
  // meet share their target.
  typedef enum int {
    CASE_NEW,
    CASE_JOIN,
    CASE_RENAME,
    CASE_UNION
  } owner_case_e;

  class merge_sets;
    bit keep_loser;
    int owner[int];
    int member[int];
    int height           [$];
    int forward          [$];
    int last_member[int];
    int last_forward     [$];

    function new(bit keep_loser);
      this.keep_loser = keep_loser;
    endfunction

    function owner_case_e merge(int loser, int winner);
      int loser_set;
      int winner_set;
      int kept;
      int gone;
      if (owner.exists(loser) && owner.exists(winner)) begin
        loser_set  = owner[loser];
        winner_set = owner[winner];
        if (height[loser_set] > height[winner_set] ||
            (height[loser_set] == height[winner_set] && keep_loser)) begin
          kept = loser_set;
          gone = winner_set;
        end else begin
          kept = winner_set;
          gone = loser_set;
        end
        forward[gone] = kept;
        if (height[gone] + 1 > height[kept]) height[kept] = height[gone] + 1;
        owner.delete(loser);
        owner[winner] = kept;
        member[loser] = kept;
        return CASE_UNION;
      end
      if (owner.exists(loser)) begin
        owner[winner] = owner[loser];
        member[loser] = owner[loser];
        owner.delete(loser);
        return CASE_RENAME;
      end
      if (owner.exists(winner)) begin
        member[loser] = owner[winner];
        return CASE_JOIN;
      end
      height.push_back(0);
      forward.push_back(-1);
      owner[winner] = height.size() - 1;
      member[loser] = height.size() - 1;
      return CASE_NEW;
    endfunction

    function int tallest();
      int best;
      best = -1;
      foreach (height[s]) if (height[s] > best) best = height[s];
      return best;
    endfunction

    function void end_row();
      last_member  = member;
      last_forward = forward;
      owner.delete();
      member.delete();
      height.delete();
      forward.delete();
    endfunction

    // Hops from the set of a label merged on the row above, -1 if unmerged
    function int hops(int label);
      int set;
      int count;
      if (!last_member.exists(label)) return -1;
      set   = last_member[label];
      count = 0;
      while (last_forward[set] >= 0) begin
        set = last_forward[set];
        count++;
      end
      return count;
    endfunction
  endclass

  merge_sets sets_loser_kept = new(1'b1);
  merge_sets sets_winner_kept = new(1'b0);
  longint    case_count                   [4];
  longint    clock_rename_union;
  longint    clock_chain;
  longint    lookups_forwarded;
  longint    lookups_three_hops;
  int        hops_peak;
  int        height_peak;
  longint    row_unions;
  longint    row_unions_peak;

  // Requirements of the merge-set tests, checked at the end
  bit        need_cases;
  bit        need_rename_union_clock;
  int        need_hops;
  bit        need_labels_home;
  bit        sets_trace;

  always @(posedge clk) begin
    if (!rst_n) begin
      sets_loser_kept.end_row();
      sets_loser_kept.end_row();
      sets_winner_kept.end_row();
      sets_winner_kept.end_row();
      row_unions = 0;
    end else begin
      owner_case_e lane_case[usk_label_pkg::LAB_LANES];

      if (sets_trace) begin
        for (int lane = 0; lane < usk_label_pkg::LAB_LANES; lane++) begin
          if (eqt.root_req[lane])
            $display(
                "[%0d] lookup %0d, %0d or %0d hops",
                cycle,
                eqt.root_label[lane],
                sets_loser_kept.hops(
                    int'(eqt.root_label[lane])
                ),
                sets_winner_kept.hops(
                    int'(eqt.root_label[lane])
                )
            );
          if (eqt.merge_valid[lane])
            $display(
                "[%0d] merge %0d into %0d", cycle, eqt.merge_source[lane], eqt.merge_target[lane]
            );
        end
        if (eqt.row_done) $display("[%0d] row done", cycle);
      end

      // Lookups read the sets of the row above
      for (int lane = 0; lane < usk_label_pkg::LAB_LANES; lane++) begin
        if (eqt.root_req[lane]) begin
          int loser_hops;
          int winner_hops;
          int fewest;
          loser_hops  = sets_loser_kept.hops(int'(eqt.root_label[lane]));
          winner_hops = sets_winner_kept.hops(int'(eqt.root_label[lane]));
          fewest      = loser_hops < winner_hops ? loser_hops : winner_hops;
          if (fewest >= 1) lookups_forwarded++;
          if (fewest >= 3) lookups_three_hops++;
          if (fewest > hops_peak) hops_peak = fewest;
        end
      end

      // Merges of the row, lane 0 first
      for (int lane = 0; lane < usk_label_pkg::LAB_LANES; lane++) begin
        if (eqt.merge_valid[lane]) begin
          lane_case[lane] =
              sets_loser_kept.merge(int'(eqt.merge_source[lane]), int'(eqt.merge_target[lane]));
          void'(sets_winner_kept.merge(int'(eqt.merge_source[lane]), int'(eqt.merge_target[lane])));
          case_count[lane_case[lane]]++;
          if (lane_case[lane] == CASE_UNION) row_unions++;
        end
      end
      if (eqt.merge_valid == '1) begin
        if (eqt.merge_target[0] == eqt.merge_target[1] &&
            ((lane_case[0] == CASE_RENAME && lane_case[1] == CASE_UNION) ||
             (lane_case[0] == CASE_UNION && lane_case[1] == CASE_RENAME)))
          clock_rename_union++;
        if (eqt.merge_source[1] == eqt.merge_target[0]) clock_chain++;
      end

      if (eqt.row_done) begin
        if (sets_loser_kept.tallest() > height_peak) height_peak = sets_loser_kept.tallest();
        if (row_unions > row_unions_peak) row_unions_peak = row_unions;
        row_unions = 0;
        sets_loser_kept.end_row();
        sets_winner_kept.end_row();
      end
    end
  end

  // Labels handed out and neither freed as roots nor released as merged
  function automatic int labels_away();
    int count;
    count = 0;
    foreach (label_out[l]) if (label_out[l] && !released.exists(l)) count++;
    return count;
  endfunction

  function automatic void report_sets();
    int away;
    $display(
        "STATS %s: owner cases new set %0d, join %0d, rename %0d, union %0d; rename and union into one root in one clock %0d, chains in one clock %0d",
        test_name, case_count[CASE_NEW], case_count[CASE_JOIN], case_count[CASE_RENAME],
        case_count[CASE_UNION], clock_rename_union, clock_chain);
    $display(
        "STATS %s: tallest set %0d, most unions in a row %0d, lookups of forwarded sets %0d, of three hops or more %0d, most hops %0d",
        test_name, height_peak, row_unions_peak, lookups_forwarded, lookups_three_hops, hops_peak);
    if (need_cases && (case_count[CASE_NEW] == 0 || case_count[CASE_JOIN] == 0 ||
                       case_count[CASE_RENAME] == 0 || case_count[CASE_UNION] == 0))
      fail("an owner case was never seen");
    if (need_rename_union_clock && clock_rename_union == 0)
      fail("no rename and union into one root were seen in one clock");
    if (need_hops > 0 && hops_peak < need_hops)
      fail($sformatf("no lookup of a set %0d hops from its root was seen", need_hops));
    if (need_labels_home) begin
      away = labels_away();
      $display("STATS %s: %0d labels away from the free lists at the end", test_name, away);
      if (away != 0) fail($sformatf("%0d labels never returned to the free lists", away));
    end
  endfunction

  // ===========================================================================
  // Images
  // ===========================================================================
  function automatic core_frame u_frame(string name, int w, int h, int left, int right, int arm_w,
                                        int top_left, int top_right, int bottom, int bar_h);
    core_frame f = new(name, w, h);
    f.rect(left, top_left, left + arm_w - 1, bottom);
    f.rect(right - arm_w + 1, top_right, right, bottom);
    f.rect(left, bottom, right, bottom + bar_h - 1);
    return f;
  endfunction

  task automatic build_u_shape(ref core_frame list[$]);
    core_frame f;
    list.push_back(u_frame("u_basic", 40, 20, 4, 33, 4, 0, 0, 15, 3));
    list.push_back(u_frame("u_deep", 24, 60, 2, 20, 1, 0, 0, 56, 1));
    list.push_back(u_frame("u_right_older", 30, 24, 3, 26, 2, 6, 1, 20, 1));
    list.push_back(u_frame("u_left_older", 30, 24, 3, 26, 2, 1, 6, 20, 1));
    list.push_back(u_frame("u_wide", 300, 10, 3, 290, 2, 0, 0, 8, 1));
    list.push_back(u_frame("u_last_row", 33, 9, 0, 32, 1, 0, 0, 8, 1));
    // U inside a U, with a dot inside the inner one
    f = u_frame("u_nested", 40, 30, 1, 36, 1, 0, 0, 26, 1);
    f.rect(8, 3, 8, 19);
    f.rect(28, 3, 28, 19);
    f.rect(8, 19, 28, 19);
    f.put(18, 6);
    list.push_back(f);
    // W: three arms merging at different rows
    f = new("w_shape", 50, 30);
    f.rect(2, 0, 3, 20);
    f.rect(24, 0, 25, 12);
    f.rect(46, 0, 47, 25);
    f.rect(2, 20, 25, 21);
    f.rect(24, 12, 47, 12);
    list.push_back(f);
    // Arms joining on a diagonal only
    f = new("u_diag", 20, 16);
    for (int y = 0; y < 10; y++) begin
      f.put(1 + y / 2, y);
      f.put(18 - y / 2, y);
    end
    f.rect(6, 10, 8, 10);
    f.rect(11, 10, 13, 10);
    f.put(9, 11);
    f.put(10, 11);
    list.push_back(f);
  endtask

  task automatic build_both_sides(ref core_frame list[$]);
    core_frame f;
    // Left and right older than the middle
    f = new("both_outer_older", 24, 10);
    f.rect(2, 0, 2, 6);
    f.rect(20, 0, 20, 6);
    f.rect(11, 3, 11, 6);
    f.rect(1, 7, 21, 7);
    list.push_back(f);
    // Middle older than both sides
    f = new("both_middle_older", 24, 10);
    f.rect(11, 0, 11, 6);
    f.rect(2, 2, 2, 6);
    f.rect(20, 2, 20, 6);
    f.rect(1, 7, 21, 7);
    list.push_back(f);
    // Right side oldest, left next, middle youngest, touching on diagonals
    f = new("both_diagonal", 24, 10);
    f.rect(20, 0, 20, 6);
    f.rect(2, 1, 2, 6);
    f.rect(11, 4, 12, 6);
    f.rect(3, 7, 19, 7);
    list.push_back(f);
    // Repeated across a wide row, with the run covering several labels on
    // each side of its own label
    f = new("both_wide", 200, 12);
    for (int g = 0; g < 8; g++) begin
      int b = g * 24;
      f.rect(b + 1, g % 3, b + 1, 8);
      f.rect(b + 5, 4, b + 5, 8);
      f.rect(b + 9, 2 - g % 3, b + 9, 8);
      f.rect(b + 13, 6, b + 13, 8);
      f.rect(b + 17, (g + 1) % 3, b + 17, 8);
      f.rect(b + 1, 9, b + 17, 9);
    end
    list.push_back(f);
    // One label merged on the left, then the run meets a lower label on the
    // right on the next row too
    f = new("both_two_rows", 30, 12);
    f.rect(3, 0, 3, 5);
    f.rect(26, 1, 26, 8);
    f.rect(14, 3, 14, 5);
    f.rect(3, 6, 14, 6);
    f.rect(8, 6, 8, 8);
    f.rect(7, 9, 27, 9);
    list.push_back(f);
  endtask

  task automatic build_diag(ref core_frame list[$]);
    core_frame f;
    f = new("diag_cross", 32, 32);
    for (int i = 0; i < 32; i++) begin
      f.put(i, i);
      f.put(31 - i, i);
    end
    list.push_back(f);
    f = new("diag_parallel", 40, 24);
    for (int k = 0; k < 40; k += 3) for (int i = 0; i < 24; i++) f.put(k + i - 20, i);
    list.push_back(f);
    f = new("diag_anti", 40, 24);
    for (int k = 0; k < 60; k += 3) for (int i = 0; i < 24; i++) f.put(k - i, i);
    list.push_back(f);
    f = new("diag_zigzag", 17, 40);
    for (int i = 0; i < 40; i++) f.put((i / 8) % 2 ? 8 - i % 8 : i % 8, i);
    for (int i = 0; i < 40; i++) f.put(16 - ((i / 5) % 2 ? 4 - i % 5 : i % 5), i);
    list.push_back(f);
    // Chains crossing many beats, and two chains meeting at a tip
    f = new("diag_long", 130, 64);
    for (int i = 0; i < 64; i++) begin
      f.put(i * 2, i);
      f.put(i * 2 + 1, i);
      f.put(129 - i, i);
    end
    list.push_back(f);
    f = new("diag_checker", 21, 9);
    for (int y = 0; y < 9; y++) for (int x = 0; x < 21; x++) f.put(x, y, (x + y) % 2 == 0);
    list.push_back(f);
    f = new("diag_narrow", 2, 12);
    for (int i = 0; i < 12; i++) f.put(i % 2, i);
    list.push_back(f);
    f = new("diag_width1", 1, 7);
    f.put(0, 1);
    f.put(0, 2);
    f.put(0, 5);
    list.push_back(f);
  endtask

  task automatic build_rings(ref core_frame list[$]);
    core_frame f;
    f = new("ring_single", 16, 12);
    f.rect(2, 2, 11, 9);
    f.rect(3, 3, 10, 8, 1'b0);
    list.push_back(f);
    f = new("ring_three_holes", 24, 9);
    f.rect(1, 1, 21, 7);
    f.rect(3, 3, 5, 5, 1'b0);
    f.rect(9, 3, 11, 5, 1'b0);
    f.rect(15, 3, 17, 5, 1'b0);
    list.push_back(f);
    f = new("ring_nested", 30, 30);
    f.rect(0, 0, 29, 29);
    f.rect(1, 1, 28, 28, 1'b0);
    f.rect(4, 4, 25, 25);
    f.rect(6, 6, 23, 23, 1'b0);
    f.rect(9, 9, 20, 20);
    f.rect(10, 10, 19, 19, 1'b0);
    f.put(14, 14);
    list.push_back(f);
    f = new("ring_diamond", 24, 24);
    for (int dy = -6; dy <= 6; dy++) begin
      int dx = 6 - (dy < 0 ? -dy : dy);
      f.put(11 + dx, 11 + dy);
      f.put(11 - dx, 11 + dy);
    end
    list.push_back(f);
    // A ring corner cut to a diagonal step still closes the hole
    f = new("ring_diagonal_gap", 12, 10);
    f.rect(2, 2, 8, 7);
    f.rect(3, 3, 7, 6, 1'b0);
    f.put(8, 7, 1'b0);
    f.put(9, 8);
    list.push_back(f);
    f = new("ring_bottom", 70, 6);
    f.rect(0, 1, 69, 5);
    f.rect(2, 3, 30, 4, 1'b0);
    f.rect(40, 2, 41, 4, 1'b0);
    f.rect(50, 4, 60, 4, 1'b0);
    list.push_back(f);
  endtask

  task automatic build_inv_t(ref core_frame list[$]);
    core_frame f;
    f = new("inv_t_basic", 40, 12);
    f.rect(18, 0, 19, 8);
    f.rect(0, 9, 39, 10);
    list.push_back(f);
    f = new("inv_t_long_bar", 300, 8);
    f.rect(150, 0, 150, 5);
    f.rect(2, 6, 297, 6);
    list.push_back(f);
    f = new("inv_t_left_stem", 260, 7);
    f.rect(0, 0, 1, 4);
    f.rect(0, 5, 250, 5);
    list.push_back(f);
    f = new("inv_t_many_stems", 270, 6);
    for (int k = 0; k < 4; k++) f.rect(10 + 70 * k, 0, 10 + 70 * k, 3);
    f.rect(5, 4, 260, 4);
    list.push_back(f);
    f = new("inv_t_last_row", 200, 5);
    f.rect(100, 0, 101, 3);
    f.rect(0, 4, 199, 4);
    list.push_back(f);
    f = new("inv_t_stem_right", 220, 8);
    f.rect(210, 0, 210, 5);
    f.rect(1, 6, 211, 6);
    f.rect(3, 2, 3, 4);
    list.push_back(f);
  endtask

  task automatic build_three_bars(ref core_frame list[$]);
    core_frame f;
    f = new("bars_three", 24, 9);
    f.rect(2, 0, 4, 5);
    f.rect(10, 0, 12, 5);
    f.rect(18, 0, 20, 5);
    f.rect(2, 6, 20, 6);
    list.push_back(f);
    f = new("bars_thin", 8, 7);
    f.rect(1, 0, 1, 3);
    f.rect(3, 0, 3, 3);
    f.rect(5, 0, 5, 3);
    f.rect(1, 4, 5, 4);
    list.push_back(f);
    f = new("bars_eight", 18, 8);
    for (int k = 0; k < 8; k++) f.rect(1 + 2 * k, 0, 1 + 2 * k, 4);
    f.rect(1, 5, 15, 5);
    list.push_back(f);
    f = new("bars_staggered", 24, 9);
    f.rect(2, 2, 4, 5);
    f.rect(10, 0, 12, 5);
    f.rect(18, 1, 20, 5);
    f.rect(2, 6, 20, 6);
    list.push_back(f);
    f = new("bars_twice", 30, 12);
    f.rect(1, 0, 1, 4);
    f.rect(5, 0, 5, 4);
    f.rect(9, 0, 9, 4);
    f.rect(1, 5, 9, 5);
    f.rect(14, 0, 14, 8);
    f.rect(19, 3, 19, 8);
    f.rect(24, 1, 24, 8);
    f.rect(5, 6, 5, 8);
    f.rect(5, 9, 24, 9);
    list.push_back(f);
  endtask

  task automatic build_square_empty(ref core_frame list[$]);
    core_frame f;
    f = new("square_basic", 4, 3);
    f.rect(1, 0, 2, 1);
    list.push_back(f);
    f = new("square_left", 8, 4);
    f.rect(0, 1, 1, 2);
    list.push_back(f);
    f = new("square_right", 5, 3);
    f.rect(3, 0, 4, 1);
    list.push_back(f);
    f = new("square_row", 30, 3);
    for (int x = 0; x < 28; x += 4) f.rect(x, 0, x + 1, 1);
    list.push_back(f);
    f = new("square_twice", 6, 6);
    f.rect(2, 0, 3, 1);
    f.rect(1, 3, 2, 4);
    list.push_back(f);
    f = new("square_last_rows", 6, 2);
    f.rect(2, 0, 3, 1);
    list.push_back(f);
    f = new("square_then_gap", 9, 3);
    f.rect(6, 0, 7, 1);
    f.gap_rows = 1;
    list.push_back(f);
  endtask

  // Closed arches over later components, with dust first so labels recycle
  function automatic core_frame recycled_frame(string name, int variant);
    core_frame f = new(name, 256, 64);
    for (int y = 0; y < 12; y += 3) for (int x = (y / 3) % 2; x < 256; x += 4) f.put(x, y);
    for (int band = 0; band < 2; band++) begin
      int top = 14 + band * 24;
      for (int j = 0; j < 8; j++) begin
        int b = 32 * j;
        int start = top + ((variant + j) % 3);
        // Arch over three inner components
        f.rect(b + 1, top, b + 20, top);
        f.rect(b + 1, top, b + 1, top + 12);
        f.rect(b + 20, top, b + 20, top + 12);
        f.rect(b + 5, start + 3, b + 5, top + 12);
        f.rect(b + 9, top + 5 - (j % 3), b + 9, top + 12);
        f.rect(b + 13, top + 3 + (j % 2), b + 13, top + 12);
        // Neighbor to the right, joined under the right arm
        f.rect(b + 24, top + 1 + (j % 2), b + 24, top + 12);
        f.rect(b + 1, top + 13, b + 13, top + 13);
        f.rect(b + 19, top + 13, b + 24, top + 13);
        // Dots between the bands
        f.put(b + 28, top + 16);
        f.put(b + 16, top + 17);
      end
    end
    return f;
  endfunction

  task automatic build_recycled(ref core_frame list[$]);
    core_frame f;
    f = new("recycled_dust", 256, 20);
    for (int y = 0; y < 20; y += 2) for (int x = y % 4; x < 256; x += 3) f.put(x, y);
    list.push_back(f);
    list.push_back(recycled_frame("recycled_arches_a", 0));
    list.push_back(recycled_frame("recycled_arches_b", 1));
    list.push_back(recycled_frame("recycled_arches_c", 2));
  endtask

  function automatic core_frame v_frame(string name, int w, int pitch);
    core_frame f = new(name, w, 10);
    for (int b = 0; b + 8 <= w; b += pitch) begin
      for (int t = 0; t <= 4; t++) f.put(b + 7 - t, t);
      for (int t = 0; t <= 3; t++) f.put(b + t, 1 + t);
      f.put(b + 3, 5);
      f.put(b + 3, 6);
    end
    f.rect(0, 8, w - 1, 8);
    return f;
  endfunction

  // A run stores a root that a later run of its row merges into an older
  // root, and the row below looks that root up. Dust after each group hands
  // out labels that the table frees early.
  function automatic core_frame stored_source_frame(string name, int w, int pitch);
    core_frame f = new(name, w, 24);
    for (int band = 0; band < 3; band++) begin
      int top = band * 8;
      for (int b = 0; b + pitch <= w; b += pitch) begin
        int shift = (b / pitch + band) % 3;
        f.rect(b + 22, top, b + 23, top + 3);
        f.rect(b + 1, top + 1, b + 20 - shift, top + 2);
        f.rect(b + 1, top + 3, b + 3, top + 5);
        f.rect(b + 8 + shift, top + 3, b + 23, top + 3);
        f.put(b + 28, top + 4);
        f.put(b + 30, top + 4);
        f.put(b + 28, top + 6);
        f.put(b + 30, top + 6);
        f.rect(b + 1, top + 6, b + 26, top + 6);
      end
    end
    return f;
  endfunction

  task automatic build_v_pairs(ref core_frame list[$]);
    list.push_back(v_frame("v_pairs_64", 64, 8));
    list.push_back(v_frame("v_pairs_512", 512, 9));
  endtask

  // Ranks r < k < m < q < p. Row 8 merges p into q and q into r, and its runs
  // hold m, p, q, r, k, r. Row 9 covers m to k, then a run under the last r.
  function automatic core_frame s3_frame(string name, int w, int offset);
    core_frame f = new(name, w, 12);
    int        o = offset;
    f.rect(o + 18, 0, o + 30, 0);
    f.rect(o + 18, 0, o + 18, 7);
    f.rect(o + 30, 0, o + 30, 7);
    f.rect(o + 24, 2, o + 24, 7);
    f.rect(o + 1, 3, o + 1, 7);
    f.rect(o + 12, 4, o + 12, 7);
    f.rect(o + 6, 5, o + 6, 7);
    f.rect(o + 0, 8, o + 2, 8);
    f.rect(o + 5, 8, o + 5, 8);
    f.rect(o + 7, 8, o + 11, 8);
    f.rect(o + 13, 8, o + 17, 8);
    f.rect(o + 24, 8, o + 24, 8);
    f.rect(o + 30, 8, o + 30, 8);
    f.rect(o + 0, 9, o + 24, 9);
    f.rect(o + 29, 9, o + 31, 9);
    return f;
  endfunction

  task automatic build_s3(ref core_frame list[$]);
    core_frame f;
    list.push_back(s3_frame("s3_basic", 34, 0));
    list.push_back(s3_frame("s3_offset", 100, 61));
    // Second copy further down, after the first has completed
    f = s3_frame("s3_twice", 80, 3);
    for (int y = 0; y < 10; y++)
      for (int x = 0; x < 34; x++) if (f.pixel(x + 3, y)) f.put(x + 40, y);
    list.push_back(f);
  endtask

  task automatic build_f3(ref core_frame list[$]);
    core_frame f;
    f = new("f3_wide", MAX_WIDTH, 3);
    f.put(1000, 2);
    f.rect(10, 0, 12, 1);
    list.push_back(f);
    f = new("f3_narrow", 64, 4);
    f.rect(3, 0, 5, 2);
    f.put(60, 3);
    list.push_back(f);
    f = new("f3_wide_edge", MAX_WIDTH, 2);
    f.put(MAX_WIDTH - 1, 1);
    f.put(63, 1);
    list.push_back(f);
    f = new("f3_one", 1, 1);
    f.put(0, 0);
    list.push_back(f);
  endtask

  task automatic build_random(ref core_frame list[$]);
    int densities[6] = '{5, 20, 40, 55, 70, 90};
    for (int i = 0; i < 40; i++) begin
      core_frame f;
      int        w = (i < 8) ? i + 1 : $urandom_range(1, 64);
      int        h = $urandom_range(1, 20);
      f = new($sformatf("random_%0d", i), w, h);
      f.random_fill(densities[i%6]);
      if (i % 3 == 1) begin
        f.area_min      = $urandom_range(0, 4);
        f.area_max      = $urandom_range(0, 1) ? 0 : $urandom_range(4, 60);
        f.border_remove = $urandom_range(0, 1);
      end
      if (i % 7 == 3) f.gap_rows = 1;
      list.push_back(f);
    end
    for (int i = 0; i < 4; i++) begin
      core_frame f;
      int        widths[4] = '{257, 700, 1024, 513};
      f = new($sformatf("random_wide_%0d", i), widths[i], $urandom_range(6, 10));
      f.random_fill(densities[(i*2+1)%6]);
      list.push_back(f);
    end
  endtask

  // Patterns for the two-lane sweep. A comb over a bar gives two merges
  // into one root in a clock, a checkerboard gives run pairs sharing an
  // upper run, and an inverted comb merged away beside an older line gives a
  // lane-0 merge of a root whose later upper run lane 1 is asking for.
  task automatic build_lanes(ref core_frame list[$]);
    core_frame f;
    list.push_back(comb_frame("lanes_comb", 64, 2, 1));
    list.push_back(checker_frame("lanes_checker", 33, 6));
    f = new("lanes_forward", 640, 9);
    for (int g = 0; g < 16; g++) begin
      int b = g * 40;
      int teeth = 3 + g % 8;
      f.rect(b + 1, 0, b + 1, 5);
      f.rect(b + 4, 2, b + 4 + 2 * (teeth - 1), 2);
      for (int k = 0; k < teeth; k++) f.rect(b + 4 + 2 * k, 2, b + 4 + 2 * k, 5 + (k + g) % 2);
      f.rect(b + 1, 6, b + 4 + (g % 3), 6);
      if (g % 4 == 1) f.rect(b + 7, 7, b + 4 + 2 * teeth, 7);
    end
    list.push_back(f);
    for (int v = 0; v < 4; v++) begin
      f = new($sformatf("lanes_forward_%0d", v), 300, 10);
      for (int g = 0; g < 8; g++) begin
        int b = g * 36 + v;
        f.rect(b, 0, b, 6);
        f.rect(b + 3, 3, b + 3 + 2 * (2 + g), 3);
        for (int k = 0; k <= 2 + g; k++) f.rect(b + 3 + 2 * k, 3, b + 3 + 2 * k, 6 + v % 2);
        f.rect(b, 7, b + 3 + v % 2, 7);
      end
      list.push_back(f);
    end
  endtask

  // ===========================================================================
  // Throughput patterns
  // ===========================================================================
  function automatic core_frame comb_frame(string name, int w, int teeth_rows, int dense_rows);
    core_frame f = new(name, w, teeth_rows + 1 + dense_rows);
    for (int y = 0; y < teeth_rows; y++) for (int x = 0; x < w; x += 2) f.put(x, y);
    f.rect(0, teeth_rows, w - 1, teeth_rows + dense_rows);
    return f;
  endfunction

  function automatic core_frame comb2_frame(string name, int w);
    core_frame f = new(name, w, 7);
    for (int y = 0; y < 7; y++) begin
      if (y % 2 == 1) f.rect(0, y, w - 1, y);
      else for (int x = 0; x < w; x += 2) f.put(x, y);
    end
    return f;
  endfunction

  function automatic core_frame checker_frame(string name, int w, int h);
    core_frame f = new(name, w, h);
    for (int y = 0; y < h; y++) for (int x = (y % 2); x < w; x += 2) f.put(x, y);
    return f;
  endfunction

  // Tooth i starts one row above tooth i - 1, so the bar links each root
  // into the next and builds one chain of teeth - 1 merges
  function automatic core_frame stair_frame(string name, int w, int teeth, int dense_rows);
    core_frame f = new(name, w, teeth + 1 + dense_rows);
    for (int i = 0; i < teeth; i++) f.rect(2 * i, teeth - 1 - i, 2 * i, teeth - 1);
    f.rect(0, teeth, w - 1, teeth + dense_rows);
    return f;
  endfunction

  // Eight groups of nested arches, one new arch per group on each top row
  function automatic core_frame arches_frame(string name, int w, int depth);
    core_frame f = new(name, w, 2 * depth + 6);
    int        group_w = w / 8;
    for (int g = 0; g < 8; g++) begin
      int c = g * group_w + group_w / 2;
      for (int j = 0; j < depth; j++) begin
        int half = 2 * (depth - j);
        f.rect(c - half, 2 * j, c + half, 2 * j);
        f.rect(c - half, 2 * j, c - half, 2 * depth + 3);
        f.rect(c + half, 2 * j, c + half, 2 * depth + 3);
      end
    end
    return f;
  endfunction

  // ===========================================================================
  // Merge-set patterns
  // ===========================================================================
  // Structures ending in one union row u, drawn from column c, each returning
  // its width. A pair is an arch x from row u - 3 over a dot y on row u - 1,
  // joined by one run of row u, so x owns a new set. A lone label is an arch
  // whose left arm a run of row u stores alone and whose right arm then meets
  // the enclosing comb. A comb is a bar with one tooth after each part, and
  // each part's run reaches that tooth, so the first part's set is renamed to
  // the comb and each later part is joined or united with it. Row u + 1
  // repeats row u, so every label stored on row u is looked up. A comb of
  // depth d has its bar on row u - 2d - 3.
  //
  // The sweep folds merges of one clock that form a chain into merges to the
  // last winner, so every upper run that causes a merge is followed by one
  // that does not: the right arm of each arch and a last spare tooth of each
  // comb.
  function automatic int nest_pair(core_frame f, int c, int u);
    f.rect(c, u - 3, c + 4, u - 3);
    f.rect(c, u - 2, c, u - 1);
    f.rect(c + 4, u - 2, c + 4, u - 1);
    f.put(c + 2, u - 1);
    f.rect(c, u, c + 4, u + 1);
    return 5;
  endfunction

  function automatic int nest_lone(core_frame f, int c, int u);
    f.rect(c, u - 3, c + 2, u - 3);
    f.rect(c, u - 2, c, u + 1);
    f.rect(c + 2, u - 2, c + 2, u + 1);
    return 3;
  endfunction

  function automatic int nest_tooth(core_frame f, int col, int depth, int u);
    f.rect(col, u, col, u + 1);
    f.rect(col + 1, u - 2 * depth - 3, col + 1, u + 1);
    return 2;
  endfunction

  function automatic int nest_close(core_frame f, int c, int col, int depth, int u);
    col += nest_tooth(f, col, depth, u);
    f.rect(c, u - 2 * depth - 3, col - 1, u - 2 * depth - 3);
    return col - c;
  endfunction

  // Two equal halves, 2^h pairs in all, so the comb's set has height h
  function automatic int nest_balanced(core_frame f, int h, int c, int u);
    int col;
    if (h == 0) return nest_pair(f, c, u);
    col = c;
    col += nest_balanced(f, h - 1, col, u);
    col += nest_tooth(f, col, h, u);
    col += 1;
    col += nest_balanced(f, h - 1, col, u);
    col += nest_tooth(f, col, h, u);
    return nest_close(f, c, col, h, u);
  endfunction

  // Two balanced halves of height h - 1 and a chain of one level less, so
  // the chain's set is forwarded into a strictly taller set at every level,
  // and the innermost lone label is h hops from its root whichever set a
  // union of equal heights keeps
  function automatic int nest_chain(core_frame f, int h, int c, int u);
    int col;
    col = c;
    if (h == 0) begin
      col += nest_pair(f, col, u);
      col += nest_tooth(f, col, 1, u);
      col += 1;
      col += nest_lone(f, col, u);
      col += nest_tooth(f, col, 1, u);
      return nest_close(f, c, col, 1, u);
    end
    col += nest_balanced(f, h - 1, col, u);
    col += nest_tooth(f, col, h + 1, u);
    col += 1;
    col += nest_balanced(f, h - 1, col, u);
    col += nest_tooth(f, col, h + 1, u);
    col += 1;
    col += nest_chain(f, h - 1, col, u);
    col += nest_tooth(f, col, h + 1, u);
    return nest_close(f, c, col, h + 1, u);
  endfunction

  function automatic int nest_width(int kind, int level);
    if (kind == 0) return level == 0 ? 5 : 2 * nest_width(0, level - 1) + 7;
    return level == 0 ? 15 : 2 * nest_width(0, level - 1) + nest_width(1, level - 1) + 10;
  endfunction

  // Copies of one nest across the width, all ending on row u (kind 0 the
  // balanced comb, kind 1 the chain)
  function automatic core_frame nest_frame(string name, int w, int kind, int level);
    core_frame f;
    int        u;
    u = 2 * level + 5;
    f = new(name, w, u + 4);
    for (int c = 0; c + nest_width(kind, level) <= w; c += nest_width(kind, level) + 1) begin
      if (kind == 0) void'(nest_balanced(f, level, c, u));
      else void'(nest_chain(f, level, c, u));
    end
    return f;
  endfunction

  task automatic build_owner_cases(ref core_frame list[$]);
    list.push_back(nest_frame("owner_new_set", 16, 0, 0));
    list.push_back(nest_frame("owner_join_rename", 64, 1, 0));
    list.push_back(nest_frame("owner_union", 64, 0, 1));
    list.push_back(nest_frame("owner_all", 300, 1, 1));
  endtask

  // An arch A1 over a dot y1 and an arch A0, which is over a dot y0, with an
  // older stub B to the right. On the union row each dot joins a new set of
  // its arch, and the last run meets A0, A1 and then B. The sweep folds the
  // chain A0, A1, B of one clock into two merges to B, a rename of one set
  // and a union with the other. Seven upper runs per copy move the lane
  // alignment by one from copy to copy, so both alignments are met.
  function automatic int rename_union_part(core_frame f, int c, int variant);
    f.rect(c + 12, 0, c + 12, 5);
    f.rect(c, 1, c + 10, 1);
    f.rect(c, 1, c, 5);
    f.rect(c + 10, 1, c + 10, 5);
    f.rect(c + 4, 3, c + 8, 3);
    f.rect(c + 4, 3, c + 4, 5);
    f.rect(c + 8, 3, c + 8, 5);
    f.put(c + 2, 5);
    f.put(c + 6, 5);
    f.rect(c, 6, c + 2, 7);
    f.rect(c + 4, 6, c + 6, 7);
    f.rect(c + 8, 6, c + 12, 7);
    return 13;
  endfunction

  task automatic build_rename_union(ref core_frame list[$]);
    for (int shift = 0; shift < 2; shift++) begin
      core_frame f;
      int        c;
      int        variant;
      f       = new($sformatf("rename_union_%0d", shift), 640, 10);
      c       = shift;
      variant = 0;
      while (c + 13 <= 640) begin
        c += rename_union_part(f, c, variant) + 2 + variant % 2;
        variant++;
      end
      list.push_back(f);
    end
  endtask

  // Staircase whose last tooth, the oldest, stands on the last column of
  // an odd width, so the chain's last merge is on that column. The mirrored
  // frame puts the oldest tooth first, so the row joins one set instead.
  function automatic core_frame stair_last_frame(string name, int w, bit oldest_first);
    int        teeth;
    core_frame f;
    teeth = (w + 1) / 2;
    f     = new(name, w, teeth + 4);
    for (int i = 0; i < teeth; i++) begin
      int start;
      start = oldest_first ? i : teeth - 1 - i;
      f.rect(2 * i, start, 2 * i, teeth - 1);
    end
    f.rect(0, teeth, w - 1, teeth);
    for (int x = 1; x < w; x += 2) f.rect(x, teeth + 1, x, teeth + 3);
    return f;
  endfunction

  // Dust first, so that later labels come from the free lists, then U
  // shapes whose arms meet 40 rows down around inner components, one of
  // them a lone dot, another with its own pair of arms
  function automatic core_frame u_recycled_frame(string name, int variant);
    core_frame f;
    f = new(name, 256, 60);
    for (int y = 0; y < 8; y += 2) for (int x = y % 4; x < 256; x += 3) f.put(x, y);
    for (int j = 0; j < 6; j++) begin
      int b;
      int left_top;
      int right_top;
      b         = 40 * j;
      left_top  = 10 + (variant + j) % 3;
      right_top = 10 + (variant + 2 * j + 1) % 3;
      f.rect(b + 1, left_top, b + 1, 52);
      f.rect(b + 34, right_top, b + 34, 52);
      f.rect(b + 1, 53, b + 34, 53);
      f.put(b + 6, 30 + j);
      f.rect(b + 10, 20, b + 10, 51);
      f.rect(b + 20, 24 + j, b + 20, 51);
      f.rect(b + 10, 52, b + 20, 52);
      f.rect(b + 26, 40, b + 28, 52);
      f.rect(b + 2, 56, b + 33, 57);
    end
    return f;
  endfunction

  // A run meets lower-ranked labels on both sides of a younger stub M. The
  // left label L is an arch whose inner dot it has already won on that row,
  // so L owns a set, and the right stub R is older or younger than L in
  // turn, so the run ends in a rename or a join.
  task automatic build_both_sides_sets(ref core_frame list[$]);
    core_frame f;
    build_both_sides(list);
    f = new("both_sides_sets", 240, 12);
    for (int g = 0; g < 8; g++) begin
      int b;
      b = 30 * g;
      f.rect(b + 1, g % 2, b + 5, g % 2);
      f.rect(b + 1, g % 2, b + 1, 8);
      f.rect(b + 5, g % 2, b + 5, 8);
      f.rect(b + 3, 4, b + 3, 8);
      f.rect(b + 9, 4, b + 9, 8);
      f.rect(b + 13, 1 - g % 2, b + 13, 8);
      f.rect(b + 1, 9, b + 3, 9);
      f.rect(b + 5, 9, b + 13, 9);
      f.rect(b + 1, 10, b + 13, 10);
    end
    list.push_back(f);
  endtask

  // Rows 1 to 4 of this frame are rows r - 3 to r of the retirement window.
  // Row 2 joins a bar over long_merges + 1 dots, so the release of its log
  // outlasts the flatten of row 3, which joins a bar over short_merges + 1
  // dots and holds the closes of row 4 meanwhile. With stored set, row 2 also
  // logs a merge whose source a run of its own row names, which gives that
  // log a late release pass. Row 3 ends in singles one-pixel components and
  // the runs of A and B, and row 4 joins B into the older A with one run that
  // leaves a tally on each.
  function automatic core_frame flat_order_frame(
      string name, int w, int long_merges, int short_merges, int singles, bit stored, int shift);
    core_frame f;
    int        col;
    f   = new(name, w, 7);
    col = 0;

    // Long log of row 2
    for (int x = 0; x <= 2 * long_merges; x += 2) f.put(x, 1);
    f.rect(0, 2, 2 * long_merges, 2);
    col = 2 * long_merges + 4;

    // Stored source on row 2
    if (stored) begin
      f.rect(col + 8, 0, col + 8, 1);
      f.rect(col, 1, col + 4, 1);
      f.put(col, 2);
      f.rect(col + 4, 2, col + 8, 2);
      col += 12;
    end

    // Short log of row 3
    for (int x = 0; x <= 2 * short_merges; x += 2) f.put(col + x, 2);
    f.rect(col, 3, col + 2 * short_merges, 3);
    col += 2 * short_merges + 4 + shift;

    // Closes of row 4
    for (int k = 0; k < singles; k++) f.put(col + 2 * k, 3);
    col += 2 * singles + 2;

    // A, then B, joined on row 4
    f.rect(col, 1, col + 2, 3);
    f.rect(col + 6, 2, col + 8, 3);
    f.rect(col + 1, 4, col + 7, 4);
    return f;
  endfunction

  // Half-row fields of 2,048 dots on every other column, each closed by a
  // bar on the next row, on the left and right halves in turn, so every
  // other row logs 2,047 merges and every fourth row's bar starts at column 0
  function automatic core_frame m2_frame(string name, int w, int h);
    core_frame f;
    int        half;
    f    = new(name, w, h);
    half = w / 2;
    for (int y = 0; y + 1 < h; y += 2) begin
      int x0;
      x0 = (y / 2) % 2 == 0 ? 0 : half + 1;
      for (int x = x0; x <= x0 + half - 2; x += 2) f.put(x, y);
      f.rect(x0, y + 1, x0 + half - 2, y + 1);
    end
    return f;
  endfunction

  // The comb of depth-one unions in its arch form: y is stored by a lone run
  // before it joins x, and a spare right arm of x keeps the union in a clock
  // of its own. The first lookup of the next row reads the set forwarded by
  // the row's first union, which a newest-first flatten writes last.
  function automatic core_frame union_comb_frame(string name, int w, int periods);
    core_frame f;
    f = new(name, w, 8 * periods);
    for (int p = 0; p < periods; p++) begin
      int top;
      top = 8 * p;
      f.rect(0, top, w - 1, top);
      for (int c = 0; c < w; c += 12) begin
        f.rect(c, top, c, top + 6);
        if (c + 12 >= w) continue;
        f.rect(c + 2, top + 2, c + 9, top + 2);
        f.rect(c + 2, top + 3, c + 2, top + 4);
        f.rect(c + 7, top + 3, c + 7, top + 4);
        f.rect(c + 9, top + 3, c + 9, top + 4);
        f.rect(c + 4, top + 4, c + 5, top + 4);
        f.rect(c + 4, top + 5, c + 4, top + 6);
        f.rect(c + 6, top + 5, c + 12, top + 6);
      end
    end
    return f;
  endfunction

  // ===========================================================================
  // Operation and store probes per row
  // ===========================================================================
  // Counted by the labeler's row, as the stall figures above. A lane of the
  // dispatch is lost when it holds an operation that does not go, and it is
  // starved when the store has nothing to send. The close, done and free
  // pairs count the clocks that carry two of them.
  typedef struct {
    longint xfers;
    longint runs;
    longint tallies;
    longint merges;
    longint closes;
    longint pushes;
    longint issues;
    longint starved;
    longint lost_queue;
    longint lost_done;
    longint lost_other;
    longint lone;
    longint close_issues;
    longint close_pairs;
    longint done_held;
    longint done_out;
    longint done_pairs;
    longint frees;
    longint free_pairs;
    longint free_held;
    longint cycles;
  } row_probe_t;

  row_probe_t row_probe[int];
  longint     row_input_stall[int];

  always @(posedge clk) begin
    if (rst_n && probe_rows) begin
      row_probe_t p;
      if (row_probe.exists(label_row)) p = row_probe[label_row];
      else p = '{default: 0};
      p.cycles++;
      if (featop.valid && featop.ready) begin
        p.xfers++;
        for (int i = 0; i < FEAT_ADD_LANES; i++) begin
          if (featop.data.add_valid[i] && featop.data.add[i].area != 0) p.runs++;
          else if (featop.data.add_valid[i]) p.tallies++;
        end
        for (int i = 0; i < FEAT_MERGE_LANES; i++) p.merges += featop.data.merge_valid[i];
        for (int i = 0; i < FEAT_CLOSE_LANES; i++) p.closes += featop.data.close_valid[i];
      end
      p.pushes += $countones(u_store.u_dispatch.push_valid);
      p.issues += $countones(u_store.u_sched.issue_valid);
      if (!u_store.u_dispatch.present[0]) p.starved++;
      for (int l = 0; l < usk_feat_pkg::LANES_UPD; l++) begin
        if (u_store.u_dispatch.present[l] && !u_store.u_dispatch.go[l] &&
            (l == 0 || u_store.u_dispatch.go[0])) begin
          usk_feat_pkg::usk_fop_ctl_t c;
          c = u_store.u_dispatch.op[l].ctl;
          if (c.kind == usk_feat_pkg::OP_CLOSE && !u_store.u_dispatch.fits[l] &&
              u_store.u_dispatch.done_room <= (l == 1 && u_store.u_dispatch.is_close[0]))
            p.lost_done++;
          else if (u_store.u_dispatch.queue_count[c.label[2:0]] >= 5'(usk_feat_pkg::QUEUE_DEPTH - l))
            p.lost_queue++;
          else p.lost_other++;
        end
      end
      if (u_store.u_dispatch.present[0] && !u_store.u_dispatch.present[1]) p.lone++;
      begin
        int closes_issued;
        closes_issued = 0;
        for (int l = 0; l < usk_feat_pkg::LANES_UPD; l++) begin
          if (u_store.u_sched.issue_valid[l] &&
              u_store.u_sched.issued_op[l].ctl.kind == usk_feat_pkg::OP_CLOSE)
            closes_issued++;
        end
        p.close_issues += closes_issued;
        if (closes_issued == 2) p.close_pairs++;
      end
      if (done.valid != '0 && !done.ready) p.done_held++;
      if (done.valid != '0 && done.ready) begin
        p.done_out += $countones(done.valid);
        if (done.valid == '1) p.done_pairs++;
      end
      if (free.valid != '0 && !free.ready) p.free_held++;
      if (free.valid != '0 && free.ready) begin
        p.frees += $countones(free.valid);
        if (free.valid == '1) p.free_pairs++;
      end
      row_probe[label_row] = p;
      if (run_in.valid && !run_in.ready && (!rate_mode || feed[0].due > 0)) begin
        int r;
        r = int'(run_in.data.row);
        row_input_stall[r] = row_input_stall.exists(r) ? row_input_stall[r] + 1 : 1;
      end
    end
  end

  function automatic void report_probes();
    $display("PROBE %s: row: cycles xfers runs tallies merges closes | pushes issues close_issues close_pairs | starved lone lost_queue lost_done lost_other | done_out done_pairs done_held | frees free_pairs free_held | input stall",
             test_name);
    foreach (row_probe[r]) begin
      row_probe_t p;
      p = row_probe[r];
      $display("PROBE %s: %0d: %0d %0d %0d %0d %0d %0d | %0d %0d %0d %0d | %0d %0d %0d %0d %0d | %0d %0d %0d | %0d %0d %0d | %0d",
               test_name, r, p.cycles, p.xfers, p.runs, p.tallies, p.merges, p.closes, p.pushes,
               p.issues, p.close_issues, p.close_pairs, p.starved, p.lone, p.lost_queue,
               p.lost_done, p.lost_other, p.done_out, p.done_pairs, p.done_held, p.frees,
               p.free_pairs, p.free_held, row_input_stall.exists(r) ? row_input_stall[r] : 0);
    end
  endfunction

  // ===========================================================================
  // Reports
  // ===========================================================================
  function automatic void report_stalls(bit per_row);
    longint worst = 0;
    int     worst_row = -1;
    longint total = 0;
    int     stalled = 0;
    foreach (row_stall[r]) begin
      if (row_paced.exists(r) && !row_paced[r]) continue;
      total += row_stall[r];
      if (row_stall[r] > 0) stalled++;
      if (row_stall[r] > worst) begin
        worst     = row_stall[r];
        worst_row = r;
      end
      if (per_row && row_stall[r] > 0)
        $display(
            "  %s: sweep stall %0d, store backpressure %0d, flatten busy %0d cycles",
            row_text.exists(
                r
            ) ? row_text[r] : "?",
            row_stall[r],
            row_store_wait.exists(
                r
            ) ? row_store_wait[r] : 0,
            row_flatten.exists(
                r
            ) ? row_flatten[r] : 0
        );
    end
    $display("STATS %s: rows %0d, sweep stall cycles %0d in %0d rows, worst %0d (%s)", test_name,
             label_row, total, stalled, worst, worst_row >= 0 && row_text.exists(worst_row
             ) ? row_text[worst_row] : "none");
    $display(
        "STATS %s: run FIFO peak %0d of %0d, input stall cycles %0d, lag behind the beat rate %0d cycles",
        test_name, max_fifo, RUN_FIFO_DEPTH, input_stalls, max_lag);
    $display(
        "STATS %s: lane events: merge pairs into one root %0d, shared upper runs %0d, piece pairs %0d, lane-0 merges forwarded to lane 1 %0d",
        test_name, same_root_pairs, shared_uppers, piece_pairs, lane_forwards);
    $display("STATS %s: longest flatten %0d cycles for %0d merges", test_name, flatten_longest,
             flatten_longest_entries);
    $display("STATS %s: %0d merges logged as stored", test_name, stored_merges);
    if (test_name == "stored_source" && stored_merges == 0) fail("no merge was logged as stored");
    begin
      longint total_allocs = 0;
      longint busiest = 0;
      string  text = "";
      foreach (bank_allocs[b]) begin
        total_allocs += bank_allocs[b];
        if (bank_allocs[b] > busiest) busiest = bank_allocs[b];
        text = {text, $sformatf(" %0d", bank_allocs[b])};
      end
      $display("STATS %s: new labels per feature bank%s, busiest bank %0d%% of %0d", test_name,
               text, total_allocs == 0 ? 0 : busiest * 100 / total_allocs, total_allocs);
    end
    if (store_queue)
      $display("STATS %s: store decoupled, operation queue peak %0d", test_name, op_queue_peak);
  endfunction

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  task automatic run_test();
    core_frame list  [$];
    int        chain;
    int        wide;
    int        teeth;
    int        dense;
    int        tall;
    if (!$value$plusargs("width=%d", wide)) wide = MAX_WIDTH;
    if (!$value$plusargs("teeth=%d", teeth)) teeth = 4;
    if (!$value$plusargs("dense=%d", dense)) dense = 3;
    case (test_name)
      "u_shape":         build_u_shape(list);
      "both_sides":      build_both_sides(list);
      "diag":            build_diag(list);
      "rings":           build_rings(list);
      "inv_t":           build_inv_t(list);
      "three_bars":      build_three_bars(list);
      "square_empty":    build_square_empty(list);
      "recycled":        build_recycled(list);
      "v_pairs":         build_v_pairs(list);
      "stored_source": begin
        rate_mode = 1'b1;
        list.push_back(stored_source_frame("stored_source_narrow", 40, 40));
        list.push_back(stored_source_frame("stored_source_wide", 512, 32));
      end
      "s3":              build_s3(list);
      "f3":              build_f3(list);
      "random": begin
        enc_opts.piece_pct  = 15;
        enc_opts.marker_pct = 5;
        gap_pct             = 20;
        rec_ready_pct       = 50;
        build_random(list);
      end
      "lanes": begin
        build_lanes(list);
      end
      "watch": begin
        watch_mode = 1'b1;
        build_u_shape(list);
        build_both_sides(list);
        build_rings(list);
        build_random(list);
        list.push_back(comb_frame("watch_comb", 256, 4, 2));
        list.push_back(checker_frame("watch_checker", 96, 8));
      end
      "ecc_queue": begin
        queue_mode  = 1'b1;
        queue_frame = new("queue_random", 300, 200);
        queue_frame.random_fill(30);
        list.push_back(queue_frame);
      end
      "watch_full": begin
        watch_full_mode = 1'b1;
        bars_frame      = new("nine_bars", 9 * 64, 6);
        for (int k = 0; k < 9; k++) bars_frame.rect(16 + 64 * k, 0, 17 + 64 * k, 3);
        list.push_back(bars_frame);
        // Enough labels go round afterwards that a freed label would return
        for (int i = 0; i < 12; i++) begin
          core_frame f = new($sformatf("after_drop_%0d", i), 128, 8);
          for (int k = 0; k < 20; k++) f.rect(6 * k, k % 3, 6 * k + 2, 4 + k % 3);
          list.push_back(f);
        end
      end
      "dust": begin
        core_frame f;
        // Far more records than the record queue holds, drained slowly
        rec_ready_pct = 5;
        for (int k = 0; k < 2; k++) begin
          f = new($sformatf("dust_%0d", k), 512, 24);
          for (int y = k; y < 24; y += 2) for (int x = y % 4; x < 512; x += 3) f.put(x, y);
          list.push_back(f);
        end
      end
      "tp_dust": begin
        core_frame f;
        if (!$value$plusargs("height=%d", tall)) tall = 8;
        rate_mode     = 1'b1;
        rec_ready_pct = 100;
        probe_rows    = 1'b1;
        f             = new("dust_rows", wide, tall);
        f.area_min    = 2;
        for (int y = 0; y < tall; y += 2) for (int x = (y / 2) % 2; x < wide; x += 2) f.put(x, y);
        list.push_back(f);
      end
      "tally_ahead": begin
        enc_opts.lazy     = 1'b1;
        watchdog_cycles   = 50000;
        tally_rule_broken = 1'b1;
        list.push_back(comb_frame("comb_lazy", 40, 1, 0));
      end
      "tp_comb": begin
        rate_mode     = 1'b1;
        rec_ready_pct = 25;
        list.push_back(comb_frame("comb", wide, teeth, dense));
      end
      "tp_checker": begin
        rate_mode     = 1'b1;
        rec_ready_pct = 25;
        list.push_back(checker_frame("checker", wide, 8));
      end
      "tp_stair": begin
        if (!$value$plusargs("chain=%d", chain)) chain = 1023;
        rec_ready_pct = 25;
        rate_mode     = 1'b1;
        // Rows above the last tooth only build the staircase, so they are
        // sent as fast as the sweep takes them
        rate_from     = chain - 2;
        list.push_back(stair_frame($sformatf("stair_%0d", chain), wide, chain + 1, 3));
      end
      "tp_arches": begin
        rate_mode     = 1'b1;
        rec_ready_pct = 25;
        list.push_back(arches_frame("arches", wide, 24));
      end
      "tp_comb2": begin
        rate_mode     = 1'b1;
        rec_ready_pct = 25;
        list.push_back(comb2_frame("comb2", wide));
      end
      "tp_v_pairs": begin
        rate_mode     = 1'b1;
        rec_ready_pct = 25;
        list.push_back(v_frame("v_pairs_wide", wide, 8));
      end
      "owner_cases": begin
        need_cases = 1'b1;
        build_owner_cases(list);
      end
      "rename_union": begin
        need_rename_union_clock = 1'b1;
        build_rename_union(list);
      end
      "three_hop": begin
        need_hops = 3;
        list.push_back(nest_frame("three_hop_chain", 1024, 1, 3));
        list.push_back(nest_frame("three_hop_balanced", 512, 0, 3));
      end
      "unwritten": begin
        rate_mode     = 1'b1;
        rec_ready_pct = 25;
        need_hops     = 1;
        list.push_back(union_comb_frame("union_comb", wide, 4));
      end
      "stair_last": begin
        list.push_back(stair_last_frame("stair_last_63", 63, 1'b0));
        list.push_back(stair_last_frame("stair_last_63_mirrored", 63, 1'b1));
        list.push_back(stair_last_frame("stair_last_257", 257, 1'b0));
        list.push_back(stair_last_frame("stair_last_1023", 1023, 1'b0));
      end
      "u_recycled": begin
        core_frame f;
        f = new("u_recycled_dust", 256, 20);
        for (int y = 0; y < 20; y += 2) for (int x = y % 4; x < 256; x += 3) f.put(x, y);
        list.push_back(f);
        for (int v = 0; v < 3; v++)
        list.push_back(u_recycled_frame($sformatf("u_recycled_%0d", v), v));
      end
      "both_sides_sets": build_both_sides_sets(list);
      "flat_order": begin
        // The long log outlasts the short one by a few sizes, so the flatten
        // of row 4 starts at several points of the release
        bit stored;
        int extra  [4] = '{16, 40, 100, 300};
        stored      = $test$plusargs("stored");
        need_window = 1'b1;
        for (int k = 0; k < 4; k++) begin
          string name;
          name = $sformatf("flat_order_%0d", extra[k]);
          list.push_back(flat_order_frame(name, 2048, 200 + extra[k], 200, 17, stored, k));
        end
        list.push_back(flat_order_frame("flat_order_fifteen", 2048, 400, 200, 15, stored, 0));
      end
      "m2": begin
        rate_mode        = 1'b1;
        need_labels_home = 1'b1;
        list.push_back(m2_frame("m2_alternate", wide, 24));
      end
      "exhaust": begin
        core_frame f;
        exhaust_mode = 1'b1;
        if (!$value$plusargs("width=%d", wide)) wide = 256;
        if (!$value$plusargs("height=%d", tall)) tall = 6;
        f = new("exhaust_dots", wide, tall);
        for (int y = 0; y < tall; y += 2) for (int x = 0; x < wide; x += 2) f.put(x, y);
        f.rect(0, tall - 1, wide - 1, tall - 1);
        list.push_back(f);
        f = new("exhaust_rows", 300, 5);
        for (int y = 0; y < 5; y++) for (int x = y % 2; x < 300; x += 3) f.put(x, y);
        list.push_back(f);
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
        return;
      end
    endcase

    void'($value$plusargs("rate=%d", rate_mode));
    void'($value$plusargs("piece_pct=%d", enc_opts.piece_pct));
    if ($test$plusargs("lazy_pieces")) enc_opts.lazy = 1'b1;
    void'($value$plusargs("marker_pct=%d", enc_opts.marker_pct));
    if ($test$plusargs("show"))
      foreach (list[i]) begin
        $display("%s:", list[i].name);
        list[i].show();
      end
    if (queue_mode) begin
      fork
        drive_queue_errors();
      join_none
    end
    if (watch_full_mode) begin
      mark_inject = '{arm: 1'b0, mem: MEM_MARK, double_bit: 1'b1, bit_a: 10'd0, bit_b: 10'd1};
      force u_labeler.u_upper.inject = mark_inject;
      force u_labeler.u_upper.stage5_inject = u_labeler.u_upper.stage5_live & {2{mark_window}};
    end
    if (watch_mode) begin
      force u_labeler.u_upper.inject = mark_inject;
      watch_injecting = 1'b1;
      fork
        drive_mark_injections();
      join_none
    end
    send_frames(list);
    wait_done();
    if (watch_mode) begin
      watch_injecting = 1'b0;
      while (mark_inject.arm) @(posedge clk);
      $display(
          "STATS %s: %0d single and %0d double injections, %0d corrected, %0d detected, %0d logged",
          test_name, mark_singles, mark_doubles, mark_corrected, mark_detected, mark_logged);
      $display("STATS %s: %0d marks lost, %0d records poisoned, %0d hits on filtered components",
               test_name, mark_lost, mark_poisoned, mark_filtered);
      if (mark_corrected != mark_singles || mark_detected != mark_doubles)
        fail("rightmost-run ECC events do not match the injections");
      if (mark_logged != mark_detected) fail("a rightmost-run double-bit error was not logged");
      // Frame-end records count the events of their frame's time, and the
      // last injections may fall after the last frame end
      $display("STATS %s: frame-end records count %0d corrected and %0d uncorrected", test_name,
               end_corrected, end_uncorrected);
      if (end_corrected == 0 || end_corrected > mark_corrected || end_uncorrected == 0 ||
          end_uncorrected > mark_detected)
        fail("frame-end ECC counts do not follow the injections");
      $display("STATS %s: watched roots %0d completed, %0d continued, %0d completed by their mark",
               test_name, watch_closes, watch_leaves, watch_cancels);
      if (mark_lost != mark_detected) fail("a detected error did not drop its mark");
      if (watch_closes == 0 || watch_leaves == 0 || watch_cancels == 0)
        fail("a watch list outcome was never seen");
      if (mark_doubles < 20 || mark_singles < 5 || mark_poisoned < 10)
        fail("too few rightmost-run injections");
    end

    if (queue_mode) begin
      $display(
          "STATS %s: %0d entries logged, %0d errors lost, %0d lost in the model, %0d table reads failed in one cycle",
          test_name, queue_entries, seen_lost, model_lost, table_burst);
      if (expected_log.size() != 0 || model_words.size() != 0)
        fail($sformatf("%0d entries expected but not logged", expected_log.size()));
      if (seen_lost != model_lost)
        fail($sformatf("%0d errors reported lost, %0d expected", seen_lost, model_lost));
      if (model_lost == 0) fail("the flood overran nothing");
      if (queue_entries + seen_lost != 51 + 2 * table_burst)
        fail($sformatf(
             "%0d entries and %0d lost for %0d errors",
             queue_entries,
             seen_lost,
             51 + 2 * table_burst
             ));
      if (burst_seen != table_burst)
        fail($sformatf(
             "%0d table reads failed in one cycle, the queue took %0d", table_burst, burst_seen));
    end
    if (watch_full_mode) begin
      $display(
          "STATS %s: %0d marks lost, %0d logged, %0d watch joins, %0d full, %0d WATCH_FULL logged, %0d poisoned",
          test_name, mark_detected, mark_logged, watch_joins, full_seen, full_logged,
          mark_poisoned);
      if (mark_detected != 9 || mark_logged != 9 || watch_joins != 9)
        fail("nine rightmost-run errors were not each detected, logged and watched");
      if (full_seen != 1 || full_logged != 1 || dropped_labels.size() != 1)
        fail("the ninth root did not find the watch list full exactly once");
      if (mark_poisoned != 9) fail($sformatf("%0d records poisoned, expected 9", mark_poisoned));
      if (end_uncorrected == 0 || end_uncorrected > 9)
        fail($sformatf("frame-end records count %0d uncorrected errors", end_uncorrected));
    end

    // A normal frame after exhaustion must come out exact
    if (exhaust_mode) begin
      core_frame f;
      exhaust_mode = 1'b0;
      list.delete();
      f = new("after_exhaust", 40, 10);
      f.random_fill(30);
      list.push_back(f);
      send_frames(list);
      wait_done();
    end
  endtask

  initial begin
    rst_n           = 1'b0;
    cycle           = 0;
    errors          = 0;
    first_error     = "";
    rate_mode       = 1'b0;
    rate_from       = 0;
    gap_pct         = 0;
    rec_ready_pct   = 70;
    exhaust_mode    = 1'b0;
    watch_mode      = 1'b0;
    queue_mode      = 1'b0;
    watch_full_mode = 1'b0;
    model_lost      = 0;
    seen_lost       = 0;
    queue_entries   = 0;
    table_burst     = 0;
    burst_seen      = 0;
    watch_joins     = 0;
    full_seen       = 0;
    full_logged     = 0;
    mark_singles    = 0;
    mark_doubles    = 0;
    mark_corrected  = 0;
    mark_detected   = 0;
    mark_lost       = 0;
    mark_logged     = 0;
    mark_poisoned   = 0;
    mark_filtered   = 0;
    watch_closes    = 0;
    end_corrected   = 0;
    end_uncorrected = 0;
    watch_leaves    = 0;
    watch_cancels   = 0;
    enc_opts        = '{lazy: 1'b0, piece_pct: 0, marker_pct: 0};
    watchdog_cycles = 2000000;
    stall_cycles    = 200000;
    row_due         = 0;
    max_lag         = 0;
    input_stalls    = 0;
    xfers_sent      = 0;
    pace_offset     = 0;
    last_paced      = 1'b0;
    frames_sent     = 0;
    frames_done     = 0;
    next_slot       = 0;
    next_seq        = 0;
    tail_flushed    = 1'b1;
    newest          = null;
    records_seen    = 0;
    frees_seen      = 0;
    dones_seen      = 0;
    label_row       = 0;
    rows_queued     = 0;
    max_fifo        = 0;
    slot_info       = '0;
    foreach (slot_busy[i]) slot_busy[i] = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "u_shape";
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("stall=%d", stall_cycles));
    trace                   = $test$plusargs("trace");
    store_queue             = $test$plusargs("store_queue");
    need_lanes              = $test$plusargs("need_lanes");
    probe_rows              = 1'b0;
    tally_rule_broken       = 1'b0;
    need_cases              = 1'b0;
    need_rename_union_clock = 1'b0;
    need_hops               = 0;
    need_labels_home        = 1'b0;
    need_window             = 1'b0;
    sets_trace              = $test$plusargs("sets_trace");
    if (!$value$plusargs("max_stall=%d", max_input_stalls)) max_input_stalls = -1;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    fork
      run_test();
      begin
        while (cycle < watchdog_cycles && cycle - last_progress < stall_cycles) @(posedge clk);
        fail($sformatf(
             "watchdog after %0d cycles, %0d without progress: %0d of %0d frames done, %0d transfers unsent",
             cycle,
             cycle - last_progress,
             frames_done,
             frames_sent,
             feed.size()
             ));
      end
    join_any
    disable fork;

    if (frees_seen != dones_seen)
      fail($sformatf("%0d labels released for %0d components", frees_seen, dones_seen));
    $display("%s: %0d frames, %0d records, %0d labels released, %0d transfers, %0d cycles",
             test_name, frames_sent, records_seen, frees_seen, xfers_sent, cycle);
    report_stalls(rate_mode);
    if (probe_rows) report_probes();
    report_sets();
    if (max_input_stalls >= 0 && input_stalls > max_input_stalls)
      miss("stall", $sformatf("%0d input stall cycles, at most %0d allowed", input_stalls, max_input_stalls
           ));
    if (need_lanes && (same_root_pairs == 0 || shared_uppers == 0 || piece_pairs == 0 ||
                       lane_forwards == 0))
      fail("a two-lane event was never seen");
    if (need_window) begin
      $display(
          "STATS %s: retirement window open %0d cycles, %0d with the close queue full, %0d flatten merges taken in it",
          test_name, window_cycles, window_full_cycles, window_merges);
      if (window_full_cycles == 0)
        fail("the flatten start never fell in the retirement window with the close queue full");
    end
    if (tally_rule_broken) begin
      $display("STATS %s: %0d tallies ahead of the scan column caught by the checker", test_name,
               u_labeler.u_labeler_chk.tally_ahead_count);
      if (u_labeler.u_labeler_chk.tally_ahead_count == 0)
        fail("no tally ahead of the scan column was caught");
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else if (errors == misses) begin
      $display("FAIL %s: %0d errors, misses only: %s", test_name, errors, miss_figures());
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, first_error);
      $fatal(1, "%0d errors", errors);
    end
  end

  // Flatten order against retirement. This is the last process of the
  // module, so that the random streams of the others keep their seeds.
  always @(posedge clk) begin
    if (!rst_n) begin
      swept_flat <= 1'b0;
    end else begin
      if (u_labeler.u_sweep.row_begin) swept_flat <= 1'b0;
      else if (u_table.u_flatten.swap) swept_flat <= 1'b1;

      if (swept_flat && u_labeler.retiring && !u_labeler.row_swapped) begin
        window_cycles++;
        if (u_labeler.u_retire.close_count == 5'(u_labeler.u_retire.CLOSE_DEPTH))
          window_full_cycles++;
      end
      if (swept_flat && u_labeler.retiring && eqt.flat_valid != '0 && eqt.flat_ready) begin
        int lane;
        lane = eqt.flat_valid[0] ? 0 : 1;
        window_merges++;
        fail($sformatf(
             "flatten merge of label %0d into %0d taken while its row still retires",
             eqt.flat_loser[lane],
             eqt.flat_winner[lane]
             ));
      end
    end
  end

endmodule
