// =============================================================================
// usk_tb_tests_fixes.svh : filtered dust at full width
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
