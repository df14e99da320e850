// =============================================================================
// usk_tb_tests_release.svh : stress cases for data loss and hangs
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================
bit          rel_stop = 0;
bit          rel_hold    [CAMERAS];
bit          rel_busy    [CAMERAS];
int          rel_active = 0;
int unsigned rel_stall_cycles = 8000;
err_entry_t  rel_optional[$];
int          rel_log_seen[CAMERAS][32];

// Longest run of cycles in which a camera offered a beat and was refused
longint unsigned rel_stall_run    [CAMERAS];
longint unsigned rel_stall_longest[CAMERAS];
always @(posedge clk) begin
  for (int c = 0; c < CAMERAS; c++) begin
    if (rst_n && s_axis_tvalid[c] && !s_axis_tready[c]) begin
      rel_stall_run[c] = rel_stall_run[c] + 1;
      if (rel_stall_run[c] > rel_stall_longest[c]) rel_stall_longest[c] = rel_stall_run[c];
    end else rel_stall_run[c] = 0;
  end
end

// Accepted beats, for reducing a failure
bit rel_show_beats = 0;
initial rel_show_beats = $test$plusargs("rel_beats");
always @(posedge clk) begin
  if (rel_show_beats && rst_n) begin
    for (int c = 0; c < CAMERAS; c++)
    if (s_axis_tvalid[c] && s_axis_tready[c])
      $display("[%0d] beat camera %0d user %0d last %0d data %012h", cycle, c, s_axis_tuser[c],
               s_axis_tlast[c], s_axis_tdata[48*c+:48]);
  end
end

// Random set and pattern on a camera, programmed and selected but not sent
task automatic rel_job(int c, int s, int unsigned width, int unsigned height,
                       int unsigned timeout, output usk_tb_frame job);
  usk_ref_ctx ctx;
  int         pick;
  int         pattern;
  ctx         = make_ctx(width, height);
  ctx.timeout = timeout;
  pick        = $urandom_range(9, 0);
  if (pick < 2) ctx.area_min = $urandom_range(6, 2);
  if (pick == 3) ctx.area_max = $urandom_range(30, 4);
  if (pick == 4) ctx.border_remove = 1;
  if ($urandom_range(9, 0) == 0) ctx.invert = 1;
  if ($urandom_range(7, 0) == 0) begin
    ctx.roi_enable = 8'($urandom_range(255, 1));
    for (int r = 0; r < 8; r++) begin
      ctx.roi_x0[r] = $urandom_range(width - 1, 0);
      ctx.roi_x1[r] = $urandom_range(width + 2, ctx.roi_x0[r]);
      ctx.roi_y0[r] = $urandom_range(height - 1, 0);
      ctx.roi_y1[r] = $urandom_range(height + 2, ctx.roi_y0[r]);
    end
  end
  if (GRAY_BUILT) begin
    ctx.sobel_shift = $urandom_range(3, 0);
    if ($urandom_range(3, 0) == 0) ctx.thr_src = $urandom_range(7, 0);
  end
  if (MORPH_BUILT && $urandom_range(1, 0) == 0) random_morph(ctx);
  if (selected[c] == s) wait_committed(c);
  program_set(c, s, ctx);
  select_set(c, s);

  job     = new_frame(c, s);
  pattern = $urandom_range(10, 0);
  case (pattern)
    0:       job.fill_random(5);
    1:       job.fill_random(25);
    2:       job.fill_random(45);
    3:       job.fill_random(65);
    4:       job.fill_comb();
    5:       job.fill_checker();
    6:       job.fill_spiral();
    7:       job.fill_staircase();
    8:       job.fill_u_recycle();
    default: job.fill_blobs(1 + width * height / 40);
  endcase
  job.hblank_min  = 32;
  job.hblank_max  = 32 + $urandom_range(40, 0);
  job.vblank      = $urandom_range(1, 0) * $urandom_range(120, 0);
  job.gap_percent = $urandom_range(1, 0) * 10;
  job.name = $sformatf(
      "%0dx%0d pattern %0d min %0d max %0d border %0d invert %0d roi %02h limg %0d %s",
      width,
      height,
      pattern,
      ctx.area_min,
      ctx.area_max,
      ctx.border_remove,
      ctx.invert,
      ctx.roi_enable,
      ctx.label_image,
      morph_str(
          ctx
      )
  );
endtask

// A random protocol fault that the frame's size allows, FAULT_NONE if none.
// A stall counts toward the timeout only once the frame is granted, so it
// lasts longer than any other camera's frame can hold the grant.
function automatic void rel_fault(usk_tb_frame job);
  int bpl;
  int kind;
  bpl  = job.beats_per_line();
  kind = $urandom_range(4, 0);
  case (kind)
    0:
    if (bpl >= 2) begin
      job.fault       = FAULT_SHORT;
      job.fault_row   = $urandom_range(job.height - 1, 0);
      job.fault_beats = $urandom_range(bpl - 1, 1);
      job.send_rest   = $urandom_range(1, 0);
    end
    1: begin
      job.fault       = FAULT_LONG;
      job.fault_row   = $urandom_range(job.height - 1, 0);
      job.fault_beats = $urandom_range(5, 1);
    end
    2:
    if (job.height >= 2) begin
      job.fault     = FAULT_EARLY_SOF;
      job.fault_row = $urandom_range(job.height - 1, 1);
      job.vblank    = $urandom_range(12, 0);
    end
    3: begin
      job.fault        = FAULT_STALL;
      job.fault_row    = $urandom_range(job.height - 1, 0);
      job.fault_beats  = $urandom_range(bpl - 1, job.fault_row == 0 ? 1 : 0);
      job.fault_cycles = rel_stall_cycles;
      if (job.fault_row == 0 && bpl < 2) job.fault = FAULT_NONE;
    end
    default: job.fault = FAULT_EXTRA;
  endcase
  if (job.fault != FAULT_NONE)
    job.name = {
      job.name,
      $sformatf(" fault %0d row %0d beats %0d", job.fault, job.fault_row, job.fault_beats)
    };
endfunction

// A fault on a frame whose set is programmed and selected. A frame that
// ends with an early start of frame waits for its follower, which may take
// longer than a timeout, so its set gets none. A stall needs one.
task automatic rel_add_fault(usk_tb_frame job);
  rel_fault(job);
  if (job.fault == FAULT_EARLY_SOF && job.ctx.timeout != 0) job.ctx.timeout = 0;
  else if (job.fault == FAULT_STALL && job.ctx.timeout == 0) job.ctx.timeout = 400;
  else return;
  program_set(job.camera, job.set, job.ctx);
endtask

// Wait until a camera is idle and each of its frames that must be published is
task automatic rel_wait_camera(int c, longint unsigned limit, string what);
  longint unsigned start;
  start = cycle;
  forever begin
    bit waiting;
    waiting = 0;
    for (int i = 0; i < expected[c].size(); i++) if (!expected[c][i].may_drop) waiting = 1;
    if (!waiting && cam_idle(c)) return;
    if (cycle - start > limit) begin
      fail($sformatf("%s: camera %0d frames unpublished after %0d cycles", what, c, limit));
      return;
    end
    @(posedge clk);
  end
endtask

// Every camera idle, every slot free, the readers caught up. Frames left
// in the queues were never published, and each must have been allowed to go.
task automatic rel_settle(string what, longint unsigned limit);
  for (int c = 0; c < CAMERAS; c++) begin
    longint unsigned start;
    start = cycle;
    while (!cam_idle(c)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: camera %0d still sending after %0d cycles", what, c, limit));
        break;
      end
    end
  end
  poll_reg(REG_STATUS, 32'hf, 32'h0, limit, {what, ": slots in use"});
  repeat (600) @(posedge clk);
  for (int c = 0; c < CAMERAS; c++) begin
    while (expected[c].size() > 0) begin
      usk_tb_frame job;
      job = expected[c][0];
      if (!job.may_drop) begin
        fail($sformatf(
             "%s: camera %0d seq %0d %s never published", what, c, job.seq, job.name));
        void'(expected[c].pop_front());
      end else break;
    end
  end
endtask

// Frames as they are handed over, with +rel_trace
function automatic void rel_trace(usk_tb_frame job);
  if ($test$plusargs("rel_trace"))
    $display("[%0d] camera %0d seq %0d set %0d: %s", cycle, job.camera, job.seq, job.set, job.name);
endfunction

// Empty the log. Entries of expected_errors must appear, those of
// rel_optional may, and anything else fails. Seen codes are counted per
// camera in rel_log_seen.
task automatic rel_check_log(string what);
  logic       [31:0] count;
  logic       [31:0] head0;
  logic       [31:0] head1;
  err_entry_t        seen  [$];

  apb.rd(REG_ERRLOG_COUNT, count);
  if (count[31:16] != 0)
    fail($sformatf("%s: %0d error entries lost, the test keeps below 16", what, count[31:16]));
  for (int k = 0; k < 40; k++) begin
    err_entry_t e;
    apb.rd(REG_ERRLOG_HEAD1, head1);
    if (!head1[31]) break;
    apb.rd(REG_ERRLOG_HEAD0, head0);
    e.code   = head0[4:0];
    e.camera = head0[9:8];
    e.seq    = head0[31:16];
    e.detail = head1[15:0];
    seen.push_back(e);
    apb.wr(REG_ERRLOG_POP, 0);
  end
  if (seen.size() != count[7:0])
    fail($sformatf("%s: ERRLOG_COUNT said %0d, %0d entries read", what, count[7:0], seen.size()));
  apb.wr(REG_ERR_IRQ, 3);

  foreach (seen[i]) begin
    bit found;
    found = 0;
    rel_log_seen[seen[i].camera][seen[i].code]++;
    foreach (expected_errors[k]) begin
      if (expected_errors[k].code == seen[i].code &&
          (expected_errors[k].any_camera || expected_errors[k].camera == seen[i].camera) &&
          (expected_errors[k].any_seq || expected_errors[k].seq == seen[i].seq) &&
          (expected_errors[k].any_detail || expected_errors[k].detail == seen[i].detail)) begin
        expected_errors.delete(k);
        found = 1;
        break;
      end
    end
    if (!found) begin
      foreach (rel_optional[k]) begin
        if (rel_optional[k].code == seen[i].code && rel_optional[k].camera == seen[i].camera &&
            (rel_optional[k].any_seq || rel_optional[k].seq == seen[i].seq)) begin
          rel_optional.delete(k);
          found = 1;
          break;
        end
      end
    end
    if (!found) fail($sformatf("%s: unexpected error entry %s", what, err_str(seen[i])));
    else $display("[%0d] %s: error entry %s", cycle, what, err_str(seen[i]));
  end
  foreach (expected_errors[k])
    fail($sformatf("%s: missing error entry %s", what, err_str(expected_errors[k])));
  expected_errors.delete();
  rel_optional.delete();
endtask

function automatic void rel_optional_error(int code, int c, int seq, bit any_seq = 0);
  err_entry_t e;
  e.code       = code;
  e.camera     = c;
  e.seq        = seq & 16'hffff;
  e.detail     = 0;
  e.any_seq    = any_seq;
  e.any_detail = 1;
  e.any_camera = 0;
  rel_optional.push_back(e);
endfunction

task automatic rel_random_bus();
  set_backpressure($urandom_range(100, 15), $urandom_range(100, 15), $urandom_range(100, 20), 2,
                   $urandom_range(120, 4));
endtask

// Background traffic on a camera until rel_stop
task automatic rel_background(int c, int unsigned max_width, int unsigned max_height);
  int k;
  k = 0;
  while (!rel_stop) begin
    usk_tb_frame job;
    if (rel_hold[c]) begin
      @(posedge clk);
      continue;
    end
    rel_busy[c] = 1;
    rel_job(c, 1 + k % 7, $urandom_range(max_width, 4), $urandom_range(max_height, 1), 0, job);
    send(job);
    rel_busy[c] = 0;
    k++;
    while (!(cam_idle(c) || rel_stop)) @(posedge clk);
  end
endtask

// Reads of CAM_DROPS for every camera
task automatic rel_drops(output int drops[CAMERAS]);
  logic [31:0] data;
  for (int c = 0; c < CAMERAS; c++) begin
    apb.rd(cam_reg(c, CAM_DROPS), data);
    drops[c] = data;
  end
endtask

// ===========================================================================
// Ring full under four cameras
// ===========================================================================
// Small rings and readers that pause at random, so frames of every camera
// are dropped while the others publish. Every published frame must be exact,
// the frame after a drop must report it, and for each camera the frames sent
// less the frames published must equal CAM_DROPS and its RING_FULL entries.
task automatic test_rel_ring_multi();
  int phases;
  int per_camera;
  int drops_before[CAMERAS];
  int drops_after [CAMERAS];
  int checked     [CAMERAS];
  int sent        [CAMERAS];
  int dropped_total;
  bit [3:0] stopped;

  phases     = 4;
  per_camera = 3;
  void'($value$plusargs("phases=%d", phases));
  for (int c = 0; c < CAMERAS; c++)
    program_ring(c, {8'(8'h70 + c), 32'h0}, 12 + 2 * HIST_RECORDS + $urandom_range(20, 0));
  dropped_total = 0;

  for (int phase = 0; phase < phases; phase++) begin
    rel_drops(drops_before);
    for (int c = 0; c < CAMERAS; c++) begin
      checked[c] = frames_checked[c];
      sent[c]    = 0;
    end
    // Some readers stop for the whole phase, the others now and then
    rel_stop = 0;
    stopped  = 4'($urandom_range(15, 1));
    fork
      while (!rel_stop) begin
        for (int c = 0; c < CAMERAS; c++) reader_pause[c] = stopped[c] || $urandom_range(1, 0);
        rel_random_bus();
        repeat ($urandom_range(3000, 300)) @(posedge clk);
      end
    join_none
    fork
      begin
        for (int c = 0; c < CAMERAS; c++) begin
          automatic int cc = c;
          fork
            for (int k = 0; k < per_camera; k++) begin
              usk_tb_frame job;
              rel_job(cc, 1 + (phase * per_camera + k) % 7, $urandom_range(96, 4),
                      $urandom_range(10, 1), 0, job);
              job.may_drop = 1;
              send(job);
              sent[cc]++;
            end
          join_none
        end
        wait fork;
      end
    join
    for (int c = 0; c < CAMERAS; c++) while (!cam_idle(c)) @(posedge clk);
    rel_stop = 1;
    pause_readers(0);
    set_backpressure(100, 100, 100, 2, 12);
    rel_settle($sformatf("ring phase %0d", phase), 300_000);

    // Frames sent less frames published, less those dropped before the phase
    rel_drops(drops_after);
    for (int c = 0; c < CAMERAS; c++) begin
      int published;
      int drops;
      published = frames_checked[c] - checked[c];
      drops     = drops_after[c] - drops_before[c];
      if (sent[c] - published != drops)
        fail($sformatf(
             "ring phase %0d camera %0d: %0d frames sent, %0d published, CAM_DROPS up by %0d",
             phase,
             c,
             sent[c],
             published,
             drops
             ));
      for (int k = 0; k < drops; k++) expect_error(ERR_RING_FULL, c, 0, 0, 1);
      dropped_total += drops;
    end
    check_error_log($sformatf("ring phase %0d", phase));
  end
  $display("[%0d] rel_ring_multi: %0d frames dropped for a full ring", cycle, dropped_total);
  if (dropped_total == 0) fail("rel_ring_multi: no frame was dropped, test too weak");
  for (int c = 0; c < CAMERAS; c++) expected[c].delete();
endtask

// ===========================================================================
// Bus errors and restarts while the other cameras stream
// ===========================================================================
// Each round halts one camera with SLVERR or DECERR on one of its next record
// slots or, with the label image, on one row of its image. Mode 0 restarts
// once the camera is idle, mode 1 restarts while a committed frame still
// streams, and mode 2 writes RESTART every few cycles from before the error
// until after it, so a restart can meet the error response.
task automatic test_rel_halt();
  int rounds;
  int drops_before[CAMERAS];
  int drops_after [CAMERAS];

  rounds = 6;
  void'($value$plusargs("rounds=%d", rounds));
  rel_drops(drops_before);
  foreach (rel_log_seen[c, k]) rel_log_seen[c][k] = 0;
  rel_stop = 0;
  for (int c = 0; c < CAMERAS; c++) begin
    automatic int cc = c;
    rel_hold[c] = 0;
    rel_busy[c] = 0;
    fork
      rel_background(cc, 120, 10);
    join_none
  end
  fork
    while (!rel_stop) begin
      rel_random_bus();
      repeat ($urandom_range(2000, 200)) @(posedge clk);
    end
  join_none

  for (int round = 0; round < rounds; round++) begin
    int                     h;
    int                     mode;
    int                     ahead;
    logic            [ 1:0] resp;
    logic            [31:0] head;
    logic            [31:0] status;
    longint unsigned        addr;
    usk_ref_ctx             ctx;
    usk_tb_frame            first;
    usk_tb_frame            second;
    usk_tb_frame            third;
    usk_tb_frame            after;
    bit                     spam;
    string                  what;

    h    = round % CAMERAS;
    mode = $urandom_range(2, 0);
    resp = $urandom_range(1, 0) ? 2'b10 : 2'b11;
    what = $sformatf("halt round %0d camera %0d mode %0d", round, h, mode);

    // Take the camera over from its background traffic
    rel_hold[h] = 1;
    while (rel_busy[h]) @(posedge clk);
    rel_wait_camera(h, 300_000, what);
    ctx             = make_ctx(40, 8);
    ctx.label_image = LIMG_BUILT && $urandom_range(1, 0);
    program_set(h, 0, ctx);
    select_set(h, 0);

    apb.rd(cam_reg(h, RING_HEAD), head);
    ahead = $urandom_range(2, 0);
    first = new_frame(h, 0);
    put_dots(first, 3 + ahead);
    first.may_drop  = 1;
    first.must_drop = 1;
    first.name      = {what, " first"};
    second          = new_frame(h, 0);
    put_dots(second, 4);
    second.may_drop  = 1;
    second.must_drop = mode != 2;
    second.name      = {what, " second"};

    spam             = mode == 2;
    if (spam)
      fork
        while (spam) begin
          apb.wr(cam_reg(h, CAM_CTRL), 32'h3);
          repeat ($urandom_range(12, 1)) @(posedge clk);
        end
      join_none
    send(first);
    send(second);
    if (first.limg_on && $urandom_range(1, 0)) begin
      addr = first.limg_base + $urandom_range(first.height - 1, 0) * first.limg_stride;
      mem.add_error_range(addr, addr + 2 * first.width - 1, resp, 1);
    end else begin
      addr = ring_base[h] + 64 * ((head[23:0] + ahead) % ring_size[h]);
      mem.add_error_range(addr, addr + 63, resp, 1);
    end
    expect_error(resp == 2'b10 ? ERR_SLVERR : ERR_DECERR, h, first.seq, 0);
    rel_optional_error(ERR_RESTART_DROP, h, first.seq);
    rel_optional_error(ERR_RESTART_DROP, h, second.seq);

    if (mode == 2) begin
      // The restarts may clear the halt before a poll sees it
      while (!(second.sent && mem.error_ranges.size() == 0)) @(posedge clk);
      repeat (3000) @(posedge clk);
      spam = 0;
      repeat (20) @(posedge clk);
    end else begin
      poll_reg(cam_reg(h, CAM_STATUS), 32'h1, 32'h1, 200_000, what);
      while (!(second.sent)) @(posedge clk);
      if (mode == 1) begin
        third = new_frame(h, 0);
        put_dots(third, 2);
        third.hblank_min = 200;
        third.hblank_max = 240;
        third.may_drop   = 1;
        third.must_drop  = 1;
        third.name       = {what, " third"};
        send(third);
        wait_committed(h);
        if (third.sent) fail({what, ": the third frame ended before the restart, test too weak"});
        expect_error(ERR_RESTART_DROP, h, third.seq, 0);
      end else repeat (4000) @(posedge clk);
    end
    apb.wr(cam_reg(h, CAM_CTRL), 32'h3);
    apb.rd(cam_reg(h, CAM_STATUS), status);
    if (status[0]) fail({what, ": HALTED still set after RESTART"});

    after = new_frame(h, 0);
    put_dots(after, 3);
    after.name = {what, " after restart"};
    send(after);
    rel_wait_camera(h, 300_000, what);
    rel_check_log(what);
    rel_hold[h] = 0;
  end

  rel_stop = 1;
  for (int c = 0; c < CAMERAS; c++) while (rel_busy[c] || !cam_idle(c)) @(posedge clk);
  set_backpressure(100, 100, 100, 2, 12);
  wait_done(200_000, "halt");
  rel_check_log("halt end");

  // Only restarts drop frames here
  rel_drops(drops_after);
  for (int c = 0; c < CAMERAS; c++) begin
    if (drops_after[c] - drops_before[c] != rel_log_seen[c][ERR_RESTART_DROP])
      fail($sformatf(
           "halt: camera %0d CAM_DROPS up by %0d with %0d RESTART_DROP entries",
           c,
           drops_after[c] - drops_before[c],
           rel_log_seen[c][ERR_RESTART_DROP]
           ));
    expect_reg(cam_reg(c, CAM_STATUS), 32'h1, 32'h0, "HALTED at the end");
  end
endtask

// ===========================================================================
// Small and odd sizes on four cameras
// ===========================================================================
// Widths of one to thirteen pixels and the widest, heights of one to three
// rows, back to back on every camera with the bus under random backpressure.
// Some frames carry a protocol fault that their size allows.
task automatic test_rel_sizes();
  int widths [$] = '{1, 2, 3, 4, 5, 7, 8, 9, 12, 13, 2044, 2047, MAX_WIDTH};
  int heights[$] = '{1, 2, 3};
  int rounds;

  // A row of 4,096 dots at the widest gives 4,096 records
  rounds           = 3;
  rel_stall_cycles = 40000;
  void'($value$plusargs("rounds=%d", rounds));
  for (int c = 0; c < CAMERAS; c++) program_ring(c, {8'(8'h80 + c), 32'h0}, 16384);
  for (int round = 0; round < rounds; round++) begin
    rel_random_bus();
    fork
      begin
        for (int c = 0; c < CAMERAS; c++) begin
          automatic int cc = c;
          fork
            for (int k = 0; k < 6; k++) begin
              usk_tb_frame job;
              int          w;
              int          h;
              w = widths[$urandom_range(widths.size() - 1, 0)];
              h = heights[$urandom_range(heights.size() - 1, 0)];
              rel_job(cc, 1 + (k + round) % 7, w, h, 0, job);
              job.vblank = $urandom_range(1, 0) * $urandom_range(8, 0);
              if ((k + cc + round) % 4 == 3 && k < 5) rel_add_fault(job);
              send(job);
            end
          join_none
        end
        wait fork;
      end
    join
    for (int c = 0; c < CAMERAS; c++) while (!cam_idle(c)) @(posedge clk);
    set_backpressure(100, 100, 100, 2, 12);
    wait_done(200_000, $sformatf("sizes round %0d", round));
    check_error_log($sformatf("sizes round %0d", round));
  end
endtask

// ===========================================================================
// Protocol faults on four cameras at once
// ===========================================================================
// Each camera sends frames with random faults, beats without a start of
// frame after each timeout, and a frame behind each early start of frame,
// while the bus is under random backpressure. The log is emptied after every
// phase, which keeps it below 16 entries.
task automatic test_rel_faults();
  int phases;
  int truncs[CAMERAS];

  phases = 5;
  void'($value$plusargs("phases=%d", phases));
  for (int c = 0; c < CAMERAS; c++) truncs[c] = 0;
  for (int phase = 0; phase < phases; phase++) begin
    rel_random_bus();
    fork
      begin
        for (int c = 0; c < CAMERAS; c++) begin
          automatic int cc = c;
          fork
            for (int k = 0; k < 3; k++) begin
              usk_tb_frame job;
              rel_job(cc, 1 + (k + phase) % 7, $urandom_range(80, 4), $urandom_range(9, 1), 0,
                      job);
              if (k < 2) rel_add_fault(job);
              if (job.fault inside {FAULT_SHORT, FAULT_EARLY_SOF, FAULT_STALL}) truncs[cc]++;
              send(job);
              rel_trace(job);
              if (job.fault == FAULT_STALL) begin
                usk_tb_frame lost;
                lost = new_frame(cc, selected[cc]);
                lost.fill_random(30);
                lost.fault  = FAULT_NO_SOF;
                lost.height = $urandom_range(2, 1);
                lost.name   = "no start of frame after a timeout";
                send(lost);
                rel_trace(lost);
              end
            end
          join_none
        end
        wait fork;
      end
    join
    for (int c = 0; c < CAMERAS; c++) while (!cam_idle(c)) @(posedge clk);
    set_backpressure(100, 100, 100, 2, 12);
    wait_done(200_000, $sformatf("faults phase %0d", phase));
    check_error_log($sformatf("faults phase %0d", phase));
  end
  for (int c = 0; c < CAMERAS; c++) begin
    expect_reg(cam_reg(c, CAM_TRUNCS), '1, truncs[c], $sformatf("camera %0d CAM_TRUNCS", c));
    expect_reg(cam_reg(c, CAM_FRAMES), '1, next_seq[c], $sformatf("camera %0d CAM_FRAMES", c));
  end
endtask

// ===========================================================================
// Resets at random points of four-camera traffic
// ===========================================================================
task automatic test_rel_reset();
  int rounds;

  rounds = 4;
  void'($value$plusargs("rounds=%d", rounds));
  for (int round = 0; round < rounds; round++) begin
    int unsigned delay;
    int unsigned held;
    rel_random_bus();
    rel_stop   = 0;
    rel_active = CAMERAS;
    for (int c = 0; c < CAMERAS; c++) begin
      automatic int cc = c;
      fork
        begin
          for (int k = 0; k < 4 && !rel_stop; k++) begin
            usk_tb_frame job;
            rel_job(cc, 1 + (k + round) % 7, $urandom_range(200, 4), $urandom_range(12, 1), 0,
                    job);
            send(job);
          end
          rel_active--;
        end
      join_none
    end

    // A random time, then each sender finishes its frame, then the reset
    delay = $urandom_range(6000, 200);
    repeat (delay) @(posedge clk);
    rel_stop = 1;
    while (rel_active > 0) @(posedge clk);
    repeat ($urandom_range(400, 0)) @(posedge clk);
    held = $urandom_range(6, 1);
    void'($value$plusargs("reset_cycles=%d", held));
    $display("[%0d] reset round %0d after %0d cycles, %0d bursts so far, held %0d cycles", cycle,
             round, delay, mem.bursts, held);
    pause_readers(1);
    rst_n <= 1'b0;
    cams_flush();
    repeat (held) @(posedge clk);
    clear_state();
    rst_n <= 1'b1;
    @(posedge clk);
    expect_reg(REG_STATUS, '1, 0, "STATUS after reset");
    expect_reg(REG_ERRLOG_COUNT, '1, 0, "ERRLOG_COUNT after reset");
    set_backpressure(100, 100, 100, 2, 12);
    program_defaults();
    pause_readers(0);
  end

  // Normal frames after the last reset
  rel_random_bus();
  fork
    begin
      for (int c = 0; c < CAMERAS; c++) begin
        automatic int cc = c;
        fork
          for (int k = 0; k < 3; k++) begin
            usk_tb_frame job;
            rel_job(cc, 1 + k, $urandom_range(160, 4), $urandom_range(10, 1), 0, job);
            send(job);
          end
        join_none
      end
      wait fork;
    end
  join
  for (int c = 0; c < CAMERAS; c++) while (!cam_idle(c)) @(posedge clk);
  set_backpressure(100, 100, 100, 2, 12);
  wait_done(200_000, "after resets");
  check_error_log("after resets");
endtask

// ===========================================================================
// Slow bus with every frame resource held
// ===========================================================================
// Dense frames on four cameras against a bus that takes a beat on a fifth
// to a third of the cycles, so the slots, the histogram buffers and the
// remap buffers are held and the input stalls. Every set has a timeout above
// the line blanking, so a stall that the block causes must not cut a frame.
task automatic test_rel_slow_bus();
  int frames;
  int timeout;

  frames  = 4;
  timeout = 300;
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("timeout=%d", timeout));
  rel_stop = 0;
  fork
    while (!rel_stop) begin
      set_backpressure($urandom_range(35, 20), $urandom_range(35, 20), $urandom_range(40, 20), 10,
                       $urandom_range(200, 40));
      repeat ($urandom_range(1500, 300)) @(posedge clk);
    end
  join_none
  fork
    begin
      for (int c = 0; c < CAMERAS; c++) begin
        automatic int cc = c;
        fork
          for (int k = 0; k < frames; k++) begin
            usk_tb_frame job;
            rel_job(cc, 1 + k % 7, $urandom_range(256, 32), $urandom_range(12, 2), timeout, job);
            if (k % 2 == 0) job.fill_random(40);
            job.gap_percent = 0;
            job.vblank      = 0;
            send(job);
          end
        join_none
      end
      wait fork;
    end
  join
  for (int c = 0; c < CAMERAS; c++) while (!cam_idle(c)) @(posedge clk);
  rel_stop = 1;
  set_backpressure(100, 100, 100, 2, 12);
  wait_done(400_000, "slow bus");
  for (int c = 0; c < CAMERAS; c++)
    $display("[%0d] slow bus: camera %0d stalled %0d cycles", cycle, c, cam_stalls(c));
  check_error_log("slow bus");

  // Dust alone, whose records exceed the bus, so the block holds the
  // granted camera back for longer than the timeout
  begin
    usk_ref_ctx      ctx;
    usk_tb_frame     job;
    longint unsigned stalls;
    ctx         = make_ctx(512, 16);
    ctx.timeout = timeout;
    program_set(0, 0, ctx);
    select_set(0, 0);
    stalls               = cam_stalls(0);
    rel_stall_longest[0] = 0;
    set_backpressure(15, 15, 30, 10, 100);
    for (int k = 0; k < 2; k++) begin
      job = new_frame(0, 0);
      job.fill_dust(2, 2);
      job.hblank_min = 32;
      job.hblank_max = 32;
      job.vblank     = 0;
      job.name       = "dust on a slow bus";
      send(job);
    end
    while (!cam_idle(0)) @(posedge clk);
    set_backpressure(100, 100, 100, 2, 12);
    wait_done(400_000, "slow bus dust");
    $display(
        "[%0d] slow bus: dust stalled the input %0d cycles, at most %0d in a row, against a timeout of %0d",
        cycle, cam_stalls(0) - stalls, rel_stall_longest[0], timeout);
    if (rel_stall_longest[0] <= timeout)
      fail("slow bus: no stall of the dust frames outlasted the timeout, test too weak");
    check_error_log("slow bus dust");
  end
  for (int c = 0; c < CAMERAS; c++)
    expect_reg(cam_reg(c, CAM_TRUNCS), '1, 0, $sformatf("camera %0d CAM_TRUNCS", c));
endtask

// ===========================================================================
// Ring boundary
// ===========================================================================
// With the reader stopped, a frame that needs exactly RING_SIZE - 1 slots is
// published and the next one, which finds no free slot, is dropped, with
// the head at a new place in every trial so the frame wraps past the end.
// A ring of one slot then drops every frame.
task automatic test_rel_ring_edge();
  usk_tb_frame        job;
  logic        [31:0] head;
  int                 size;
  int                 records;

  records = $urandom_range(12, 1);
  size    = records + HIST_RECORDS + 2;
  program_ring(2, {8'h52, 32'h0}, size);
  program_set(2, 1, make_ctx(64, 4));
  select_set(2, 1);
  for (int trial = 0; trial < 6; trial++) begin
    string what;
    what = $sformatf("ring edge trial %0d, %0d records in a ring of %0d", trial, records, size);

    // Move the head, then stop reading
    job  = new_frame(2, 1);
    put_dots(job, $urandom_range(records, 0));
    job.name = {what, ", moving the head"};
    send(job);
    wait_done(50_000, what);
    pause_readers(1);

    // RING_SIZE - 1 slots, then a frame into the full ring
    job = new_frame(2, 1);
    put_dots(job, records);
    job.name = {what, ", filling the ring"};
    send(job);
    while (!(job.sent)) @(posedge clk);
    repeat (2000) @(posedge clk);
    apb.rd(cam_reg(2, RING_HEAD), head);
    if (head[23:0] != (reader_tail[2] + size - 1) % size)
      fail($sformatf(
           "%s: RING_HEAD %0d with the tail at %0d, the frame of %0d slots fills the ring",
           what,
           head[23:0],
           reader_tail[2],
           size - 1
           ));
    job = new_frame(2, 1);
    put_dots(job, 0);
    job.may_drop  = 1;
    job.must_drop = 1;
    job.name      = {what, ", into the full ring"};
    send(job);
    expect_error(ERR_RING_FULL, 2, job.seq, 0);
    while (!(job.sent)) @(posedge clk);
    repeat (2000) @(posedge clk);
    pause_readers(0);

    // Published after the drop, and reports it
    job = new_frame(2, 1);
    put_dots(job, 1);
    job.name = {what, ", after the drop"};
    send(job);
    wait_done(50_000, what);
    check_error_log(what);
  end
  expect_reg(cam_reg(2, CAM_DROPS), '1, 6, "CAM_DROPS after the ring edge trials");

  // A ring of one slot holds no record, so every frame is dropped
  program_ring(3, {8'h53, 32'h0}, 1);
  program_set(3, 1, make_ctx(32, 3));
  select_set(3, 1);
  for (int k = 0; k < 3; k++) begin
    job = new_frame(3, 1);
    put_dots(job, k);
    job.may_drop  = 1;
    job.must_drop = 1;
    job.name      = "ring of one slot";
    send(job);
    expect_error(ERR_RING_FULL, 3, job.seq, 0);
  end
  while (!cam_idle(3)) @(posedge clk);
  poll_reg(cam_reg(3, CAM_DROPS), '1, 3, 50_000, "ring of one slot");
  expect_reg(cam_reg(3, RING_HEAD), '1, 0, "RING_HEAD of a ring of one slot");
  program_ring(3, {8'h53, 32'h0}, 64);
  job = new_frame(3, 1);
  put_dots(job, 2);
  job.name = "after the ring of one slot";
  send(job);
  wait_done(50_000, "ring of one slot");
  check_error_log("ring of one slot");
endtask

// ===========================================================================
// Short first line of one beat
// ===========================================================================
// The first beat of a frame carries both the start of frame and the end of
// line, so row 0 is cut after four pixels. Frames of every kind follow on
// the same camera, with and without the rest of the cut frame on the wire,
// on every camera at once.
task automatic rel_first_beat_camera(int c, int trials);
  for (int trial = 0; trial < trials; trial++) begin
    usk_tb_frame job;
    usk_ref_ctx  ctx;
    string       what;
    int          rest;
    int          follow;
    rest   = $urandom_range(1, 0);
    follow = $urandom_range(3, 0);
    what   = $sformatf("first beat camera %0d trial %0d rest %0d follow %0d", c, trial, rest,
                       follow);
    ctx    = make_ctx($urandom_range(24, 5), $urandom_range(7, 2));
    if (selected[c] == 1) wait_committed(c);
    program_set(c, 1, ctx);
    select_set(c, 1);
    job = new_frame(c, 1);
    job.fill_random(60);
    job.fault       = FAULT_SHORT;
    job.fault_row   = 0;
    job.fault_beats = 1;
    job.send_rest   = rest;
    job.vblank      = $urandom_range(20, 0);
    job.name        = {what, ", cut"};
    send(job);
    rel_trace(job);

    ctx = make_ctx($urandom_range(80, 8), $urandom_range(4, 1));
    if (selected[c] == 2) wait_committed(c);
    program_set(c, 2, ctx);
    select_set(c, 2);
    job = new_frame(c, 2);
    job.fill_random(40);
    case (follow)
      1: begin
        job.fault       = FAULT_LONG;
        job.fault_row   = 0;
        job.fault_beats = 1;
      end
      2: begin
        job.fault       = FAULT_SHORT;
        job.fault_row   = 0;
        job.fault_beats = 1;
      end
      3: job.fault = FAULT_EXTRA;
      default: ;
    endcase
    job.name = {what, $sformatf(", follower %0dx%0d", job.width, job.height)};
    send(job);
    rel_trace(job);
    rel_wait_camera(c, 100_000, what);
  end
endtask

task automatic test_rel_first_beat();
  int trials;
  trials = 2;
  void'($value$plusargs("trials=%d", trials));
  for (int round = 0; round < 3; round++) begin
    rel_random_bus();
    fork
      begin
        for (int c = 0; c < CAMERAS; c++) begin
          automatic int cc = c;
          fork
            rel_first_beat_camera(cc, trials);
          join_none
        end
        wait fork;
      end
    join
    set_backpressure(100, 100, 100, 2, 12);
    wait_done(50_000, "first beat");
    check_error_log($sformatf("first beat round %0d", round));
  end
endtask

// ===========================================================================
// One-beat frames waiting behind another camera
// ===========================================================================
// Cameras 1 to 3 each offer a frame whose first beat also ends row 0, and
// nothing after it, while camera 0 streams a frame, so the beats wait in
// their input buffers and are granted one after another. Each frame must
// end truncated, once.
task automatic test_rel_lone_beat();
  usk_tb_frame long_job;
  usk_tb_frame cut;
  int          delay;
  int          cams;

  delay = 100;
  cams  = 3;
  void'($value$plusargs("delay=%d", delay));
  void'($value$plusargs("cams=%d", cams));
  program_set(0, 1, make_ctx(64, 8));
  select_set(0, 1);
  long_job = new_frame(0, 1);
  long_job.fill_blobs(10);
  long_job.hblank_min = 60;
  long_job.hblank_max = 60;
  long_job.name       = "camera 0 streaming";
  send(long_job);
  while (!long_job.started) @(posedge clk);
  for (int c = 1; c <= cams; c++) begin
    program_set(c, 1, make_ctx(17 + 4 * c, 6));
    select_set(c, 1);
    cut = new_frame(c, 1);
    cut.fill_random(60);
    cut.fault       = FAULT_SHORT;
    cut.fault_row   = 0;
    cut.fault_beats = 1;
    cut.name        = $sformatf("camera %0d one beat", c);
    repeat (delay) @(posedge clk);
    send(cut);
  end
  wait_done(50_000, "lone beat");
  check_error_log("lone beat");
  for (int c = 1; c <= cams; c++)
    expect_reg(cam_reg(c, CAM_FRAMES), '1, 1, $sformatf("camera %0d CAM_FRAMES", c));
endtask

// ===========================================================================
// Camera enable cleared in mid-frame
// ===========================================================================
// While the other cameras stream, one camera's CAM_CTRL.ENABLE is cleared in
// the middle of a frame, which must still be published. The camera's next
// frame is discarded whole without an error and without a sequence number,
// and the frame after the enable is set again is published. The last round
// clears CTRL.ENABLE the same way with every other camera idle.
task automatic test_rel_enable();
  int rounds;

  rounds = 5;
  void'($value$plusargs("rounds=%d", rounds));
  rel_stop = 0;
  for (int c = 0; c < CAMERAS; c++) begin
    automatic int cc = c;
    rel_hold[c] = 0;
    rel_busy[c] = 0;
    fork
      rel_background(cc, 100, 8);
    join_none
  end
  for (int round = 0; round <= rounds; round++) begin
    int               h;
    bit               all_cameras;
    logic      [15:0] enable_reg;
    logic      [31:0] seq;
    usk_ref_ctx       ctx;
    usk_tb_frame      job;
    string            what;

    h      = round % CAMERAS;
    all_cameras = round == rounds;
    what   = $sformatf("enable round %0d camera %0d%s", round, h, all_cameras ? " all_cameras" : "");
    if (all_cameras) begin
      rel_stop = 1;
      for (int c = 0; c < CAMERAS; c++) while (rel_busy[c] || !cam_idle(c)) @(posedge clk);
    end else begin
      rel_hold[h] = 1;
      while (rel_busy[h]) @(posedge clk);
    end
    rel_wait_camera(h, 300_000, what);
    enable_reg = all_cameras ? REG_CTRL : cam_reg(h, CAM_CTRL);
    ctx = make_ctx($urandom_range(96, 16), 12);
    program_set(h, 0, ctx);
    select_set(h, 0);

    // Cleared in mid-frame
    job = new_frame(h, 0);
    job.fill_blobs(12);
    job.hblank_min = 60;
    job.hblank_max = 80;
    job.name       = {what, ", cleared in this frame"};
    send(job);
    while (!job.started) @(posedge clk);
    repeat ($urandom_range(600, 100)) @(posedge clk);
    apb.wr(enable_reg, 0);
    if (job.sent) fail({what, ": the frame ended before the enable was cleared, test too weak"});

    // Discarded whole
    job = new_frame(h, 0);
    job.fill_blobs(8);
    job.commits = 0;
    job.name    = {what, ", discarded"};
    cam_push(job);
    while (!job.sent) @(posedge clk);
    repeat (4000) @(posedge clk);
    apb.rd(cam_reg(h, CAM_SEQ), seq);
    if (seq[15:0] != 16'(next_seq[h]))
      fail($sformatf("%s: CAM_SEQ %0d after a discarded frame, expected %0d", what, seq[15:0],
                     next_seq[h]));

    // Published again
    apb.wr(enable_reg, 1);
    job = new_frame(h, 0);
    job.fill_blobs(8);
    job.name = {what, ", enabled again"};
    send(job);
    rel_wait_camera(h, 300_000, what);
    check_error_log(what);
    rel_hold[h] = 0;
  end
  wait_done(100_000, "enable");
  for (int c = 0; c < CAMERAS; c++)
    expect_reg(cam_reg(c, CAM_FRAMES), '1, next_seq[c], $sformatf("camera %0d CAM_FRAMES", c));
  check_error_log("enable");
endtask

// ===========================================================================
// Context set kept through reset
// ===========================================================================
// A set with every option on is written, the block is reset, and the set is
// read back and used unchanged by the first frame after the reset. Its fields
// are kept but the label image option resets to 0, so that frame has no label
// image. A second frame after the set is written again has it.
task automatic test_rel_set_reset();
  usk_ref_ctx  ctx;
  usk_ref_ctx  kept;
  usk_tb_frame job;

  ctx               = make_ctx(64, 12);
  ctx.label_image   = limg_allowed();
  ctx.border_remove = 1;
  ctx.area_min      = 2;
  program_set(1, 3, ctx);
  select_set(1, 3);
  job = new_frame(1, 3);
  job.fill_blobs(20);
  job.name = "before reset";
  send(job);
  wait_done(50_000, "before reset");

  pause_readers(1);
  rst_n <= 1'b0;
  cams_flush();
  repeat (6) @(posedge clk);
  clear_state();
  rst_n <= 1'b1;
  @(posedge clk);
  expect_reg(set_reg(1, 3, SET_FRAME_SIZE), '1, {2'b0, 14'(ctx.height), 2'b0, 14'(ctx.width)},
             "SET_FRAME_SIZE after reset");
  expect_reg(set_reg(1, 3, SET_AREA_MIN), '1, 32'(ctx.area_min), "SET_AREA_MIN after reset");
  expect_reg(set_reg(1, 3, SET_OPTIONS), '1, {30'b0, 1'b0, ctx.border_remove},
             "SET_OPTIONS after reset");
  kept             = ctx.copy();
  kept.label_image = 0;
  sets[1][3]       = kept;

  // Set used unchanged
  program_ring(1, {8'h51, 32'h0}, 256);
  apb.wr(cam_reg(1, CAM_SELECT), 3);
  selected[1] = 3;
  apb.wr(cam_reg(1, CAM_CTRL), 1);
  apb.wr(REG_CTRL, 1);
  pause_readers(0);
  job = new_frame(1, 3);
  job.fill_blobs(20);
  for (int x = 0; x < 3; x++) job.put(x, 0, 1);
  job.name = "after reset";
  send(job);
  wait_done(50_000, "after reset");

  // Set written again
  wait_committed(1);
  program_set(1, 3, ctx);
  expect_reg(set_reg(1, 3, SET_OPTIONS), '1, {30'b0, ctx.label_image, ctx.border_remove},
             "SET_OPTIONS rewritten");
  job = new_frame(1, 3);
  job.fill_blobs(20);
  for (int x = 0; x < 3; x++) job.put(x, 0, 1);
  job.name = "set rewritten";
  send(job);
  wait_done(50_000, "set rewritten");
  check_error_log("set kept through reset");
endtask

// ===========================================================================
// Names
// ===========================================================================
task automatic test_release(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rel_ring_multi": test_rel_ring_multi();
    "rel_halt":       test_rel_halt();
    "rel_sizes":      test_rel_sizes();
    "rel_faults":     test_rel_faults();
    "rel_reset":      test_rel_reset();
    "rel_slow_bus":   test_rel_slow_bus();
    "rel_ring_edge":  test_rel_ring_edge();
    "rel_first_beat": test_rel_first_beat();
    "rel_lone_beat":  test_rel_lone_beat();
    "rel_enable":     test_rel_enable();
    "rel_set_reset":  test_rel_set_reset();
    default:          found = 1'b0;
  endcase
endtask
