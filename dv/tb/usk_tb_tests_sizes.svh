// =============================================================================
// usk_tb_tests_sizes.svh : out-of-range frame sizes and late camera enables
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================
localparam int SIZE_FIELD_MAX = 16383;

// Context without the label image, so only the records are at stake
function automatic usk_ref_ctx size_ctx(int unsigned width, int unsigned height);
  usk_ref_ctx ctx;
  ctx             = make_ctx(width, height);
  ctx.label_image = 0;
  ctx.relabel     = 0;
  return ctx;
endfunction

task automatic size_send(int c, int s, usk_ref_ctx ctx, string name, output usk_tb_frame job);
  if (selected[c] == s) wait_committed(c);
  program_set(c, s, ctx);
  select_set(c, s);
  job      = new_frame(c, s);
  job.name = $sformatf("%s (programmed %0dx%0d, taken %0dx%0d)", name, ctx.width, ctx.height,
                       job.width, job.height);
endtask

function automatic longint unsigned camera_beats(int c);
  case (c)
    0:       return cam0.beats;
    1:       return cam1.beats;
    2:       return cam2.beats;
    default: return cam3.beats;
  endcase
endfunction

// Wait until the camera has had a given number of beats accepted
task automatic size_wait_beats(int c, longint unsigned count, string what);
  longint unsigned start;
  start = cycle;
  while (camera_beats(c) < count) begin
    @(posedge clk);
    if (cycle - start > 20_000) begin
      fail($sformatf("%s: camera %0d had %0d beats taken, waited for %0d", what, c, camera_beats(c),
                     count));
      return;
    end
  end
endtask

// ===========================================================================
// size_clamp
// ===========================================================================
// A width or height of 0 is taken as 1, and a width above the build's
// maximum as the maximum. The camera sends the lines of the frame as taken.
task automatic test_size_clamp();
  usk_tb_frame job;
  usk_ref_ctx  ctx;

  // One pixel
  ctx = size_ctx(0, 0);
  size_send(0, 1, ctx, "size 0x0, one pixel", job);
  job.fill_random(0);
  job.put(0, 0, 1);
  send(job);
  wait_done(50_000, job.name);

  // One column
  ctx = size_ctx(0, 3);
  size_send(0, 2, ctx, "size 0x3, one column", job);
  job.fill_random(50);
  job.put(0, 1, 1);
  send(job);
  wait_done(50_000, job.name);

  // Widest field value, two rows and then one
  ctx = size_ctx(SIZE_FIELD_MAX, 2);
  size_send(0, 3, ctx, "size 16383x2", job);
  job.fill_dust(97, 2);
  job.put(job.width - 1, 1, 1);
  send(job);
  wait_done(100_000, job.name);

  ctx = size_ctx(SIZE_FIELD_MAX, 0);
  size_send(0, 4, ctx, "size 16383x0", job);
  job.fill_dust(311, 1);
  job.put(job.width - 2, 0, 1);
  send(job);
  wait_done(100_000, job.name);
  check_error_log("size_clamp");
endtask

// ===========================================================================
// size_border
// ===========================================================================
// A run on column 8,191 of a frame programmed wider than the maximum touches
// column W - 1 of the frame as taken, so its record is a border record. Six
// rows keep the run off the top and bottom rows.
task automatic test_size_border();
  usk_tb_frame job;
  usk_ref_ctx  ctx;
  int          width;

  width = $urandom_range(SIZE_FIELD_MAX, MAX_WIDTH + 1);
  for (int remove = 0; remove < 2; remove++) begin
    ctx               = size_ctx(width, 6);
    ctx.border_remove = remove;
    size_send(1, 1 + remove, ctx, $sformatf("edge run, border removal %0d", remove), job);
    job.fill_random(0);
    for (int y = 1; y <= 4; y++) job.put(MAX_WIDTH - 1, y, 1);
    job.put(MAX_WIDTH / 2, 2, 1);
    send(job);
  end
  wait_done(100_000, "size_border");
  check_error_log("size_border");
endtask

// ===========================================================================
// size_edge
// ===========================================================================
// Width 0 under every neighborhood source. The frame is one column wide, so
// every neighbor comes from column 0, and the pixels past the width on the
// wire are random.
task automatic test_size_edge();
  usk_tb_frame job;
  usk_ref_ctx  ctx;
  int          c;
  int          s;

  for (int k = 0; k < 16; k++) begin
    c               = k % CAMERAS;
    s               = 1 + (k / CAMERAS) % 7;
    ctx             = size_ctx(0, $urandom_range(4, 2));
    ctx.thr_src     = 1 + k % 4;
    ctx.sobel_shift = $urandom_range(3, 0);
    job             = new(c, s, ctx);
    job.fill_gray();
    source_window(job, ctx, $urandom_range(60, 0), 100);
    job.ctx = ctx.copy();
    if (selected[c] == s) wait_committed(c);
    program_set(c, s, ctx);
    select_set(c, s);
    job.name = $sformatf(
        "width 0 height %0d source %0d shift %0d window %0d..%0d",
        ctx.height,
        ctx.thr_src,
        ctx.sobel_shift,
        ctx.thr_lo,
        ctx.thr_hi
    );
    send(job);
  end
  wait_done(100_000, "size_edge");
  check_error_log("size_edge");
endtask

// ===========================================================================
// size_relabel
// ===========================================================================
// Label image and relabel on, two rows, at widths taken as 1 and as the
// maximum. The memory model fails any final-image burst that is longer than
// 16 beats, crosses 256 bytes, leaves the final image area or writes a byte
// at or past 2W of a row.
task automatic test_size_relabel();
  int          widths[3];
  usk_tb_frame jobs  [$];
  usk_ref_ctx  ctx;

  widths = '{0, SIZE_FIELD_MAX, 8200};
  relabel_start();
  foreach (widths[k]) begin
    usk_tb_frame job;
    ctx = relabel_ctx(widths[k], 2, 1);
    relabel_send(2, 1 + k, ctx, 6, $sformatf("relabel programmed width %0d", widths[k]), job);
    jobs.push_back(job);
  end
  relabel_end("size_relabel");

  foreach (jobs[k]) begin
    usk_tb_frame job;
    job = jobs[k];
    if (!job.relabel_checked) continue;
    if (job.relabel_outcome != RL_DONE)
      fail($sformatf("%s: ended %s", relabel_what(job), relabel_outcome_str(job.relabel_outcome)));
    else
      $display("[%0d] %s: final image %0dx%0d checked, stride %0d", cycle, relabel_what(job),
               job.width, job.model.frame_end.last_row + 1, job.final_stride);
  end
  if (relabel_seen[RL_DONE] != $size(widths))
    fail($sformatf("size_relabel: %0d of %0d jobs done", relabel_seen[RL_DONE], $size(widths)));
endtask

// ===========================================================================
// sof_enable
// ===========================================================================
// Beats without a start of frame right after reset are logged once as
// NO_SOF. The rest of a frame that started while the camera was disabled is
// discarded without an error, also when CAM_CTRL.ENABLE or CTRL.ENABLE is
// set during it, and the camera's next frame is processed.
task automatic test_sof_enable();
  usk_tb_frame            job;
  usk_ref_ctx             ctx;
  logic            [31:0] seq;
  longint unsigned        first;
  string                  what;

  ctx = size_ctx(20, 3);
  program_set(1, 1, ctx);
  select_set(1, 1);

  // Stray beats after reset
  job = new_frame(1, 1);
  job.fill_blobs(3);
  job.fault = FAULT_NO_SOF;
  job.name  = "stray beats after reset";
  send(job);
  job = new_frame(1, 1);
  job.fill_blobs(3);
  job.name = "frame after the stray beats";
  send(job);
  wait_done(50_000, "stray beats");
  check_error_log("stray beats");

  for (int round = 0; round < 3; round++) begin
    logic [15:0] enable_reg;
    enable_reg = round == 2 ? REG_CTRL : cam_reg(1, CAM_CTRL);
    what = round == 0 ? "CAM_CTRL set in a discarded frame" :
        round == 1 ? "CAM_CTRL set, cleared and set in a discarded frame" :
        "CTRL set in a discarded frame";
    apb.wr(enable_reg, 0);

    // Discarded whole
    job = new_frame(1, 1);
    job.fill_blobs(3);
    job.commits    = 0;
    job.hblank_min = 60;
    job.hblank_max = 60;
    job.name       = {what, ", discarded"};
    first          = camera_beats(1);
    cam_push(job);
    size_wait_beats(1, first + 3, what);
    apb.wr(enable_reg, 1);
    if (round == 1) begin
      size_wait_beats(1, first + 7, what);
      apb.wr(enable_reg, 0);
      size_wait_beats(1, first + 11, what);
      apb.wr(enable_reg, 1);
    end
    if (job.sent) fail({what, ": the frame ended before the last enable write, test too weak"});
    wait_sent(job, 20_000, what);
    repeat (300) @(posedge clk);
    apb.rd(cam_reg(1, CAM_SEQ), seq);
    if (seq[15:0] != 16'(next_seq[1]))
      fail($sformatf("%s: CAM_SEQ %0d after a discarded frame, expected %0d", what, seq[15:0],
                     next_seq[1]));
    expect_reg(REG_ERR_IRQ, 32'h1, 0, {what, ": ERR_IRQ.ENTRY"});
    expect_reg(REG_ERRLOG_COUNT, 32'hff, 0, {what, ": ERRLOG_COUNT"});

    // Processed
    job = new_frame(1, 1);
    job.fill_blobs(3);
    job.name = {what, ", next frame"};
    send(job);
    wait_done(50_000, what);
    check_error_log(what);
  end
endtask
