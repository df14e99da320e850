// =============================================================================
// usk_tb_tests_latency.svh : record latency after frame switches
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================
function automatic int unsigned latency_bound(usk_tb_frame job);
  return 2 * (job.beats_per_line() + job.hblank_max) + 256;
endfunction

// Worst record of one frame against the bound of its own width
function automatic void latency_frame_check(string what, usk_tb_frame job);
  int              key;
  int unsigned     bound;
  int unsigned     measured;
  longint unsigned worst;
  longint unsigned pixel;
  int              x;
  int              y;

  key      = latency_key(job);
  bound    = latency_bound(job);
  measured = frame_latency_count.exists(key) ? frame_latency_count[key] : 0;
  if (measured != job.model.kept.size()) begin
    fail($sformatf(
         "%s: latency measured for %0d of %0d records of %s",
         what,
         measured,
         job.model.kept.size(),
         job.name
         ));
    return;
  end
  if (job.model.kept.size() == 0) return;

  worst = frame_latency_max[key];
  pixel = frame_latency_pixel[key];
  x     = pixel % job.width;
  y     = pixel / job.width;
  $display(
      "[%0d] %s: %s on camera %0d, %0dx%0d, %0d records, latency max %0d against %0d, component ending at (%0d, %0d)",
      cycle, what, job.name, job.camera, job.width, job.height, job.model.kept.size(), worst,
      bound, x, y);
  if (worst > bound)
    miss("latency", $sformatf(
         "%s: a record of %s ending at (%0d, %0d) is written %0d cycles after input pixel (%0d, %0d) is taken, beyond two line times plus 256 cycles (%0d)",
         what,
         job.name,
         x,
         y,
         worst,
         x + WINDOW_STAGES,
         y + WINDOW_STAGES,
         bound
         ));
endfunction

function automatic void latency_blanking(usk_tb_frame job);
  job.hblank_min = 32;
  job.hblank_max = 32;
  job.vblank     = 64;
endfunction

function automatic usk_ref_ctx latency_ctx(int unsigned width, int unsigned height);
  usk_ref_ctx ctx;
  ctx             = make_ctx(width, height);
  ctx.label_image = 0;
  ctx.relabel     = 0;
  return ctx;
endfunction

// Solid rectangles of 24 x 3 spread over the width
function automatic void latency_rectangles(usk_tb_frame job);
  job.fill_random(0);
  for (int x0 = 512; x0 + 24 < int'(job.width); x0 += 2048)
  for (int y = 1; y < 4; y++) for (int x = x0; x < x0 + 24; x++) job.put(x, y, 1);
endfunction

// ===========================================================================
// Narrow frame waiting behind a wide one
// ===========================================================================
// Camera 1 offers each narrow frame while camera 0's frame of 8,192 is on
// the wire, so it is granted as soon as that frame ends.
task automatic latency_switch();
  int          widths [$] = '{344, 312, 456, 576};
  usk_tb_frame wide;
  usk_tb_frame narrow;

  program_set(0, 1, latency_ctx(MAX_WIDTH, 6));
  select_set(0, 1);
  foreach (widths[k]) program_set(1, 1 + k, latency_ctx(widths[k], 6));

  foreach (widths[k]) begin
    wide = new_frame(0, 1);
    latency_rectangles(wide);
    latency_blanking(wide);
    wide.name = $sformatf("wide frame %0d", k);
    send(wide);

    // Offer the narrow frame two rows into the wide one
    while (!wide.started) @(posedge clk);
    repeat (2 * (MAX_WIDTH / 4 + 32)) @(posedge clk);
    select_set(1, 1 + k);
    narrow = new_frame(1, 1 + k);
    narrow.fill_blobs(widths[k] / 24);
    latency_blanking(narrow);
    narrow.name = $sformatf("narrow frame %0d", k);
    send(narrow);

    wait_done(200_000, "latency switch");
    latency_frame_check("latency switch", wide);
    latency_frame_check("latency switch", narrow);
  end
endtask

// ===========================================================================
// Frame after an idle block
// ===========================================================================
// Camera 3's frame is published and the block goes idle before camera 1
// sends a frame whose first row holds single pixels.
task automatic latency_idle();
  usk_tb_frame first;
  usk_tb_frame second;

  program_set(3, 1, latency_ctx(2808, 11));
  select_set(3, 1);
  first = new_frame(3, 1);
  first.fill_blobs(2808 * 11 / 200);
  latency_blanking(first);
  first.name = "frame before idle";
  send(first);
  wait_done(200_000, "latency idle");
  latency_frame_check("latency idle", first);

  repeat (4000) @(posedge clk);

  program_set(1, 1, latency_ctx(1754, 11));
  select_set(1, 1);
  second = new_frame(1, 1);
  second.fill_random(0);
  for (int x = 10; x < 1754; x += 40) second.put(x, 0, 1);
  for (int x0 = 30; x0 + 8 < 1754; x0 += 120)
    for (int y = 4; y < 8; y++) for (int x = x0; x < x0 + 8; x++) second.put(x, y, 1);
  latency_blanking(second);
  second.name = "frame after idle";
  send(second);
  wait_done(200_000, "latency idle");
  latency_frame_check("latency idle", second);
endtask

// ===========================================================================
// Test
// ===========================================================================
task automatic test_latency();
  string what;

  what = "switch";
  void'($value$plusargs("latency_case=%s", what));
  set_backpressure(70, 70, 70, 2, 40);
  encoder_frames.delete();
  frame_latency_max.delete();
  frame_latency_pixel.delete();
  frame_latency_count.delete();
  measure_latency    = 1;
  encoder_beat_times = 1;

  case (what)
    "switch": latency_switch();
    "idle":   latency_idle();
    default:  fail($sformatf("latency: no case %s", what));
  endcase

  $display("[%0d] latency %s: latency max %0d from the block input, %0d from the run encoder input",
           cycle, what, latency_max, encoder_latency_max);
  measure_latency    = 0;
  encoder_beat_times = 0;
  check_error_log("latency");
endtask
