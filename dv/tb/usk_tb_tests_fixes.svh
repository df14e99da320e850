// =============================================================================
// usk_tb_tests_fixes.svh : filtered dust, LUT writes under load, cancelled injections
// =============================================================================

// ===========================================================================
// Filtered dust at full width
// ===========================================================================
// Even rows carry one pixel on every other column, rows 4k from column 0 and
// rows 4k + 2 from column 1, and odd rows are empty, so every pixel is a
// component of its own and SET_AREA_MIN of 2 drops all of them.
function automatic void dust_rows(usk_tb_frame job);
  job.clear();
  for (int y = 0; y < int'(job.height); y += 2)
  for (int x = (y % 4 == 0) ? 0 : 1; x < int'(job.width); x += 2) job.mark(x, y);
endfunction

longint unsigned dust_row_stalls[$];

// Stall cycles of camera 0 by row, a row ending with its TLAST beat
task automatic dust_watch(int rows);
  int row;
  row = 0;
  dust_row_stalls.delete();
  repeat (rows) dust_row_stalls.push_back(0);
  while (row < rows) begin
    @(posedge clk);
    if (!rst_n) continue;
    if (s_axis_tvalid[0] && !s_axis_tready[0]) dust_row_stalls[row]++;
    if (s_axis_tvalid[0] && s_axis_tready[0] && s_axis_tlast[0]) row++;
  end
endtask

task automatic test_dust_filtered();
  int              rows;
  string           per_row;
  usk_ref_ctx      ctx;
  usk_tb_frame     job;
  longint unsigned stalls;

  rows = 8;
  void'($value$plusargs("dust_rows=%d", rows));
  set_backpressure(100, 100, 100, 2, 2);

  ctx             = make_ctx(MAX_WIDTH, rows);
  ctx.label_image = 0;
  ctx.relabel     = 0;
  ctx.area_min    = 2;
  program_set(0, 1, ctx);
  select_set(0, 1);

  job            = new_frame(0, 1);
  dust_rows(job);
  job.hblank_min = 32;
  job.hblank_max = 32;
  job.vblank     = 64;
  job.name       = $sformatf("filtered dust %0dx%0d", MAX_WIDTH, rows);

  stalls = cam_stalls(0);
  fork
    dust_watch(rows);
  join_none
  send(job);
  if (job.model.kept.size() != 0)
    fail($sformatf(
         "%s: the model keeps %0d records, none expected", job.name, job.model.kept.size()));
  wait_done(longint'(rows) * (job.beats_per_line() + 64) + 200_000, job.name);
  stalls = cam_stalls(0) - stalls;

  // Per-row figures
  per_row = "";
  foreach (dust_row_stalls[y]) per_row = {per_row, $sformatf(" %0d", dust_row_stalls[y])};
  $display("[%0d] %s: %0d input stall cycles, by row:%s", cycle, job.name, stalls, per_row);
  if (frames_checked[0] != 1)
    fail($sformatf("%s: %0d frames checked, expected 1", job.name, frames_checked[0]));
  if (stalls != 0)
    miss("stall", $sformatf(
         "%s: %0d input stall cycles at width %0d with 32 cycles of blanking, none allowed",
         job.name,
         stalls,
         MAX_WIDTH
         ));
  check_error_log("dust");
endtask

// ===========================================================================
// LUT writes under load
// ===========================================================================
// Every LUT source of these frames stays below 2,048, so entries 2,048 to
// 4,095 of both pages are never looked up and can be written while frames
// run. The Sobel magnitude is kept off the LUT sources because it can go
// above that.
localparam int LUT_FREE_FIRST = 2048;
localparam int LUT_SOURCES[5] = '{0, 1, 3, 4, 6};

int unsigned     apb_longest_lut = 0;
int unsigned     apb_longest_set = 0;
int unsigned     apb_longest_other = 0;
longint unsigned apb_lut_writes = 0;
longint unsigned apb_lut_slow = 0;
longint unsigned apb_lut_lengths[int];
int              lut_run_max = 4;

// Access length from the first cycle of the access phase to PREADY. With
// +lut_trace a LUT_DATA write over 8 cycles is shown against the last start
// of frame and the last line end taken on any camera.
task automatic lut_watch_apb();
  int unsigned     length;
  int unsigned     limit;
  longint unsigned frame_start;
  longint unsigned line_end;
  length      = 0;
  frame_start = 0;
  line_end    = 0;
  forever begin
    @(posedge clk);
    if (|(s_axis_tvalid & s_axis_tready & s_axis_tuser)) frame_start = cycle;
    if (|(s_axis_tvalid & s_axis_tready & s_axis_tlast)) line_end = cycle;
    if (!rst_n || !(psel && penable)) begin
      length = 0;
      continue;
    end
    length++;
    if (pready !== 1'b1) continue;

    if (pwrite && paddr == REG_LUT_DATA) begin
      limit = 16;
      apb_lut_writes++;
      if (length > apb_longest_lut) apb_longest_lut = length;
      if (length > limit) apb_lut_slow++;
      if (apb_lut_lengths.exists(length)) apb_lut_lengths[length]++;
      else apb_lut_lengths[length] = 1;
      if ($test$plusargs("lut_trace") && length > 8)
        $display(
            "[%0d] lut load: LUT_DATA write of %0d cycles, tvalid %b tready %b, %0d cycles after a start of frame and %0d after a line end",
            cycle, length, s_axis_tvalid, s_axis_tready, cycle - frame_start, cycle - line_end);
    end else if (paddr >= 16'h1000 && paddr < 16'h2000) begin
      limit = 16;
      if (length > apb_longest_set) apb_longest_set = length;
    end else begin
      limit = 4;
      if (length > apb_longest_other) apb_longest_other = length;
    end
    if (length > limit)
      fail($sformatf(
           "%s of %h took %0d cycles, at most %0d allowed",
           pwrite ? "write" : "read",
           paddr,
           length,
           limit
           ));
    length = 0;
  end
endtask

// A run of LUT_DATA writes from a free entry, kept in the model's copy
task automatic lut_run(int page, int first, int count);
  apb.wr(REG_LUT_ADDR, {19'b0, 1'(page), 12'(first)});
  for (int i = first; i < first + count; i++) begin
    bit value;
    value = 1'($urandom_range(1, 0));
    apb.wr(REG_LUT_DATA, {31'b0, value});
    usk_ref_ctx::lut[page][i] = value;
  end
endtask

// Two to lut_run_max writes that end past a 64-entry boundary
task automatic lut_boundary_run();
  int count;
  int first;
  count = $urandom_range(lut_run_max, 2);
  first = 64 * $urandom_range(63, LUT_FREE_FIRST / 64 + 1) - $urandom_range(count - 1, 1);
  if (first + count > 4096) count = 4096 - first;
  lut_run($urandom_range(1, 0), first, count);
endtask

// Gray stage, both LUT pages, pair addressing and morphology in one context.
// At most one dilation, so dots four pixels apart stay components of their
// own and every frame sends many records.
function automatic usk_ref_ctx lut_load_ctx(int c, int width, int height);
  usk_ref_ctx ctx;
  ctx               = make_ctx(width, height);
  ctx.label_image   = 0;
  ctx.relabel       = 0;
  ctx.thr_src       = $urandom_range(4, 0);
  ctx.sobel_shift   = $urandom_range(3, 0);
  ctx.thr_lo        = ctx.thr_src == 2 ? 512 : 1024;
  ctx.thr_hi        = ctx.thr_src == 2 ? 4095 : 2047;
  ctx.combine       = 1 + (c + $urandom_range(3, 0)) % 4;
  ctx.lut_src_a     = LUT_SOURCES[$urandom_range(4, 0)];
  ctx.lut_src_b     = LUT_SOURCES[$urandom_range(4, 0)];
  ctx.lut_pair      = c[0];
  ctx.lut_page      = c[1];
  ctx.invert        = 0;
  ctx.morph_mode[0] = 2 * $urandom_range(1, 0);
  ctx.morph_mask[0] = random_mask();
  ctx.morph_mode[1] = ctx.morph_mode[0] == 2 ? 0 : 2;
  ctx.morph_mask[1] = random_mask();
  return ctx;
endfunction

// Dots on a grid of four pixels, 70 percent of them present
function automatic void lut_dots(usk_tb_frame job);
  job.fill_random(0);
  for (int y = 1; y < int'(job.height); y += 4)
  for (int x = 1; x < int'(job.width); x += 4) if ($urandom_range(9, 0) < 7) job.put(x, y, 1);
endfunction

task automatic test_lut_load();
  int          frames;
  int          rounds;
  int          bus;
  int          runs;
  int          runs_done;
  string       lengths;
  usk_ref_ctx  ctx;
  usk_tb_frame job;

  rounds = 4;
  bus    = 10;
  runs   = 8;
  void'($value$plusargs("lut_bus=%d", bus));
  void'($value$plusargs("lut_runs=%d", runs));
  void'($value$plusargs("lut_run_max=%d", lut_run_max));
  void'($value$plusargs("lut_rounds=%d", rounds));
  frames = rounds * CAMERAS;

  // Used entries are mostly set for A >= 1,024, with a little noise
  for (int page = 0; page < 2; page++) begin
    apb.wr(REG_LUT_ADDR, {19'b0, 1'(page), 12'h0});
    for (int i = 0; i < LUT_FREE_FIRST; i++) begin
      bit value;
      value = page == 0 ? (i >= 1024) : (i >= 1024 && i % 64 >= 8);
      if ($urandom_range(19, 0) == 0) value = !value;
      apb.wr(REG_LUT_DATA, {31'b0, value});
      usk_ref_ctx::lut[page][i] = value;
    end
  end

  // Slow memory, so records queue and hold the stages behind the classifier
  set_backpressure(bus, bus, 2 * bus, 4, 60);
  fork
    lut_watch_apb();
  join_none

  for (int k = 0; k < frames; k++) begin
    int c;
    int width;
    int height;
    c = k % CAMERAS;

    // Short runs across 64-entry boundaries, each needing two LUT words the
    // classifier does not hold, go on until the camera has taken its last
    // frame, so that they meet every state of the frames in flight
    runs_done = 0;
    forever begin
      logic [31:0] seq;
      if (runs_done >= runs) begin
        if (k < CAMERAS) break;
        apb.rd(cam_reg(c, CAM_SEQ), seq);
        if (seq[15:0] == 16'(next_seq[c])) break;
      end
      lut_boundary_run();
      runs_done++;
    end

    width  = 4 * $urandom_range(64, 40);
    height = $urandom_range(24, 12);
    ctx    = lut_load_ctx(c, width, height);
    program_set(c, 1, ctx);
    select_set(c, 1);
    job = new_frame(c, 1);
    lut_dots(job);

    // Halved, every gray value and so every LUT source stays below 2,048
    foreach (job.gray[i]) job.gray[i] = job.gray[i] >> 1;
    job.hblank_min = 0;
    job.hblank_max = 8;
    job.vblank     = $urandom_range(8, 0);
    job.name = $sformatf(
        "lut load %0d %0dx%0d source %0d lut %0d/%0d pair %0d page %0d combine %0d %s",
        k,
        width,
        height,
        ctx.thr_src,
        ctx.lut_src_a,
        ctx.lut_src_b,
        ctx.lut_pair,
        ctx.lut_page,
        ctx.combine,
        morph_str(ctx)
    );
    send(job);
  end
  wait_done(200_000, "lut load");

  $display(
      "[%0d] lut load: %0d frames, %0d LUT_DATA writes, longest %0d cycles (%0d over 16), longest context-set access %0d, longest other access %0d, %0d input stall cycles",
      cycle, frames, apb_lut_writes, apb_longest_lut, apb_lut_slow, apb_longest_set,
      apb_longest_other, cam_stalls(0) + cam_stalls(1) + cam_stalls(2) + cam_stalls(3));
  lengths = "";
  foreach (apb_lut_lengths[n]) lengths = {lengths, $sformatf(" %0d:%0d", n, apb_lut_lengths[n])};
  $display("[%0d] lut load: LUT_DATA writes by cycles taken:%s", cycle, lengths);
  if (frames_checked[0] + frames_checked[1] + frames_checked[2] + frames_checked[3] != frames)
    fail($sformatf(
         "lut load: %0d frames checked, %0d sent",
         frames_checked[0] + frames_checked[1] + frames_checked[2] + frames_checked[3],
         frames
         ));
  set_backpressure(100, 100, 100, 2, 12);
  check_error_log("lut load");
endtask

// ===========================================================================
// Armed injection cancelled or replaced
// ===========================================================================
// A double-bit injection is armed for the feature store, then a refused
// write cancels it or an armed single-bit write to the free lists replaces
// it. The frames let the scoreboard pair a poisoned record, so that one is
// counted here rather than reported as a wrong record.
task automatic inject_cancel(bit replace);
  string              what;
  logic        [31:0] data;
  usk_ref_ctx         ctx;
  usk_tb_frame        job;

  what            = replace ? "inject replaced by free lists" : "inject cancelled by a refused write";
  ctx             = make_ctx(64, 12);
  ctx.label_image = 0;
  ctx.relabel     = 0;
  program_set(0, 1, ctx);
  select_set(0, 1);

  apb.wr(REG_ECC_CORR, 0);
  apb.wr(REG_ECC_UNCORR, 0);
  ecc_corrected_seen   = 0;
  ecc_uncorrected_seen = 0;
  poisoned_seen        = 0;
  apb.wr(REG_INJECT_BITS, 32'h0005_0002);
  apb.wr(REG_INJECT, {27'b0, 1'b1, 3'(MEM_FEATURES), 1'b1});
  expect_reg(REG_INJECT, '1, {26'b0, 1'b0, 1'b1, 3'(MEM_FEATURES), 1'b1},
             {what, ": INJECT when armed"});

  if (replace) begin
    apb.wr(REG_INJECT_BITS, 3);
    apb.wr(REG_INJECT, {27'b0, 1'b0, 3'(MEM_FREE_LISTS), 1'b1});
  end else begin
    apb.wr(REG_INJECT_BITS, 1023);
    apb.wr(REG_INJECT, {27'b0, 1'b0, 3'(MEM_FEATURES), 1'b1});
    expect_reg(REG_INJECT, '1, 32'h26, {what, ": INJECT after the refused write"});
  end

  for (int i = 0; i < 2; i++) begin
    job = new_frame(0, 1);
    job.fill_random(40);
    job.ecc_tolerant  = 1;
    job.inject_memory = MEM_FEATURES;
    job.inject_double = 1;
    job.name          = $sformatf("%s, frame %0d", what, i);
    send(job);
  end
  wait_done(50_000, what);

  // Only the free-list injection is seen, once, and corrected
  if (replace) expect_reg(REG_INJECT, 32'h1, 0, {what, ": INJECT.ARM after two frames"});
  else expect_reg(REG_INJECT, '1, 32'h26, {what, ": INJECT after two frames"});
  apb.rd(REG_ECC_CORR, data);
  if (data != (replace ? 1 : 0))
    fail($sformatf("%s: ECC_CORR reads %0d, expected %0d", what, data, replace ? 1 : 0));
  apb.rd(REG_ECC_UNCORR, data);
  if (data != 0) fail($sformatf("%s: ECC_UNCORR reads %0d, expected 0", what, data));
  if (ecc_uncorrected_seen != 0 || ecc_corrected_seen > (replace ? 1 : 0))
    fail($sformatf(
         "%s: frame-end records count %0d corrected and %0d uncorrected errors, at most %0d and 0 expected",
         what,
         ecc_corrected_seen,
         ecc_uncorrected_seen,
         replace ? 1 : 0
         ));
  if (poisoned_seen != 0)
    fail($sformatf("%s: %0d poisoned records, none expected", what, poisoned_seen));
  check_error_log(what);
endtask

task automatic test_inject_refused();
  inject_cancel(0);
endtask

task automatic test_inject_replaced();
  inject_cancel(1);
endtask
