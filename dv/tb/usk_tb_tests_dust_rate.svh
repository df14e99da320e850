// =============================================================================
// usk_tb_tests_dust_rate.svh : dust rows that finish thousands of components
// =============================================================================

// ===========================================================================
// Dust patterns
// ===========================================================================
// The filtered dust of dust_rows, with one slot of every group of slots on a
// dust row widened to a two-pixel run and the slot to its right left empty.
// Only the pairs pass SET_AREA_MIN 2. The pair moves along the group from one
// dust row to the next, so it meets every lane of a beat.
function automatic void dust_kept_rows(usk_tb_frame job, int group);
  job.clear();
  for (int y = 0; y < int'(job.height); y += 2) begin
    int phase;
    int pair;
    phase = (y % 4 == 0) ? 0 : 1;
    pair  = (y / 2) % (group - 1);
    for (int slot = 0; 2 * slot + phase < int'(job.width); slot++) begin
      int x;
      x = 2 * slot + phase;
      if (slot % group == pair + 1) continue;
      job.mark(x, y);
      if (slot % group == pair) job.mark(x + 1, y);
    end
  end
endfunction

// One pixel every four columns on every row, from column 0 on even rows and
// column 2 on odd rows. No two pixels touch, so each row opens 2,048
// one-pixel components and closes the 2,048 of the row above.
function automatic void dust_shifted_rows(usk_tb_frame job);
  job.clear();
  for (int y = 0; y < int'(job.height); y++)
  for (int x = 2 * (y % 2); x < int'(job.width); x += 4) job.mark(x, y);
endfunction

// Components and kept records of one row of a pattern
function automatic void dust_row_counts(usk_tb_frame job, string pattern, int group, int y,
                                        output longint unsigned components,
                                        output longint unsigned records);
  int phase;
  int slots;
  int pair;
  components = 0;
  records    = 0;
  if (pattern == "shifted") begin
    components = (int'(job.width) - 2 * (y % 2) + 3) / 4;
    return;
  end
  if (y % 2 != 0) return;
  phase      = (y % 4 == 0) ? 0 : 1;
  slots      = (int'(job.width) - phase + 1) / 2;
  components = slots;
  if (pattern != "kept") return;
  pair = (y / 2) % (group - 1);
  for (int first = 0; first < slots; first += group) begin
    if (first + pair + 1 < slots) components--;
    if (first + pair < slots && 2 * (first + pair) + phase + 1 < int'(job.width)) records++;
  end
endfunction

// ===========================================================================
// Figures
// ===========================================================================
function automatic string dust_row_list(longint unsigned values[$]);
  string text;
  text = "";
  foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
  return text;
endfunction

// Lag of each row's last beat at the run encoder behind the block input
function automatic void dust_encoder_lag(usk_tb_frame job, usk_tb_encoder_frame encoder,
                                         output longint unsigned peak,
                                         output longint unsigned last);
  int bpl;
  bpl  = job.beats_per_line();
  peak = 0;
  last = 0;
  for (int y = 0; y < int'(job.height); y++) begin
    if (!encoder.row_end.exists(y)) begin
      fail($sformatf("%s: row %0d never reached the run encoder", job.name, y));
      return;
    end
    last = encoder.row_end[y] - job.beat_time[(y+1)*bpl-1];
    if (last > peak) peak = last;
  end
endfunction

// ===========================================================================
// One camera
// ===========================================================================
// Camera 0 at the build's full width with 32 cycles of blanking. The cases
// are filtered dust, dust with kept pairs, and dust shifted on every row.
//
// A record is one burst of four 16-byte beats and the write data channel
// takes at most one beat per clock, so the bus carries at most one record
// every four cycles, 520 in a line time of 2,080 cycles at width 8,192. With
// one pair in 16 slots a dust row keeps 256 records, which are 1,024 beats
// against the 4,160 cycles of two line times. They complete within the line
// time of the row below, in which the memory at 70 percent still takes 1,456
// beats. The label image adds 1,024 beats of its own to every line time, so
// with it on one pair in 32 slots keeps 512 record beats per dust row on a
// bus that is always ready, 1,536 of 2,080 beats in the line time of the row
// below.
task automatic test_dust_rate();
  string               pattern;
  int                  rows;
  int                  bus;
  int                  group;
  int                  option;
  bit                  limg;
  int unsigned         line_time;
  int unsigned         bound;
  longint unsigned     components;
  longint unsigned     records;
  longint unsigned     stalls;
  longint unsigned     lag_peak;
  longint unsigned     lag_last;
  int                  limg_before;
  usk_ref_ctx          ctx;
  usk_tb_frame         job;
  usk_tb_encoder_frame encoder;

  pattern = "filtered";
  rows    = 12;
  bus     = 100;
  group   = 16;
  limg    = 0;
  void'($value$plusargs("dust_case=%s", pattern));
  void'($value$plusargs("dust_rows=%d", rows));
  void'($value$plusargs("dust_bus=%d", bus));
  void'($value$plusargs("dust_group=%d", group));
  if ($value$plusargs("dust_limg=%d", option)) limg = option != 0;
  if (limg && !LIMG_BUILT) begin
    fail("dust rate: the label image is asked for in a build without it");
    return;
  end
  set_backpressure(bus, bus, bus, 2, bus >= 100 ? 2 : 40);
  line_time = (MAX_WIDTH + 3) / 4 + 32;
  bound     = 2 * line_time + 256;

  ctx             = make_ctx(MAX_WIDTH, rows);
  ctx.label_image = limg;
  ctx.relabel     = 0;
  ctx.area_min    = 2;
  program_set(0, 1, ctx);
  select_set(0, 1);

  job = new_frame(0, 1);
  case (pattern)
    "filtered": dust_rows(job);
    "kept":     dust_kept_rows(job, group);
    "shifted":  dust_shifted_rows(job);
    default: begin
      fail($sformatf("dust rate: no case %s", pattern));
      return;
    end
  endcase
  job.hblank_min = 32;
  job.hblank_max = 32;
  job.vblank     = 64;
  job.name = $sformatf(
      "%s dust %0dx%0d%s", pattern, MAX_WIDTH, rows, limg ? " with label image" : "");

  // Components and records the pattern must give
  components = 0;
  records    = 0;
  for (int y = 0; y < rows; y++) begin
    longint unsigned row_components;
    longint unsigned row_records;
    dust_row_counts(job, pattern, group, y, row_components, row_records);
    components += row_components;
    records += row_records;
  end

  measure_latency    = pattern == "kept";
  encoder_beat_times = 1;
  encoder_frames.delete();
  limg_before = limg_frames;
  stalls      = cam_stalls(0);
  fork
    dust_watch(rows);
  join_none
  send(job);
  if (job.model.frame_end.components != components || job.model.kept.size() != records)
    fail($sformatf(
         "%s: the model finds %0d components and keeps %0d records, the pattern has %0d and %0d",
         job.name,
         job.model.frame_end.components,
         job.model.kept.size(),
         components,
         records
         ));

  // The scoreboard takes the probe's frame at frame end, so keep it here
  while (encoder_frames.size() == 0 && cycle < max_cycles) @(posedge clk);
  encoder = encoder_frames[0];
  wait_done(longint'(rows) * (job.beats_per_line() + 64) + 200_000, job.name);
  stalls = cam_stalls(0) - stalls;
  dust_encoder_lag(job, encoder, lag_peak, lag_last);

  $display("[%0d] %s: %0d input stall cycles, by row:%s", cycle, job.name, stalls,
           dust_row_list(dust_row_stalls));
  $display(
      "[%0d] %s: %0d components, %0d records, lag at the run encoder input peak %0d cycles and %0d on the last row",
      cycle, job.name, job.model.frame_end.components, job.model.kept.size(), lag_peak, lag_last);
  if (measure_latency)
    $display("[%0d] %s: latency max %0d mean %0d against %0d (%0d from the run encoder input)",
             cycle, job.name, latency_max, latency_count ? latency_sum / latency_count : 0, bound,
             encoder_latency_max);

  // Scoreboard results
  if (frames_checked[0] != 1)
    fail($sformatf("%s: %0d frames checked, expected 1", job.name, frames_checked[0]));
  if (records_checked != job.model.kept.size())
    fail($sformatf(
         "%s: %0d records checked, the frame has %0d", job.name, records_checked,
         job.model.kept.size()));
  if (limg && limg_frames != limg_before + 1)
    fail($sformatf("%s: the label image and remap table were not checked", job.name));

  // Rate
  if (measure_latency && latency_count != job.model.kept.size())
    fail($sformatf(
         "%s: latency measured for %0d of %0d records",
         job.name,
         latency_count,
         job.model.kept.size()
         ));
  if (measure_latency && latency_max > bound)
    miss("latency", $sformatf(
         "%s: a record is written %0d cycles after the input beat that completes its last pixel's windows, beyond two line times plus 256 cycles (%0d)",
         job.name,
         latency_max,
         bound
         ));
  if (stalls != 0)
    miss("stall", $sformatf(
         "%s: %0d input stall cycles at width %0d with 32 cycles of blanking, none allowed",
         job.name,
         stalls,
         MAX_WIDTH
         ));
  measure_latency     = 0;
  encoder_beat_times  = 0;
  latency_max         = 0;
  latency_sum         = 0;
  latency_count       = 0;
  encoder_latency_max = 0;
  check_error_log("dust rate");
endtask

// ===========================================================================
// Two cameras in turn
// ===========================================================================
// Cameras 0 and 1 each hold their next filtered dust frame at the input, so
// the arbiter grants them in turn. A frame's window runs from its first beat
// taken after the previous frame's last beat to its own last beat, and no
// stall of its camera is allowed inside it. At a switch the camera's next
// beat is due eight cycles after the last beat before it, so its stall
// cycles from then on count against it too. The stall runs come from the
// watch of the four-camera test.
task automatic test_dust_cams();
  int              frames;
  int              rows;
  int              bpl;
  longint unsigned granted_total;
  longint unsigned start     [$];
  longint unsigned last      [$];
  usk_ref_ctx      ctx;
  usk_tb_frame     jobs      [$];
  usk_tb_frame     order     [$];

  frames = 6;
  rows   = 8;
  void'($value$plusargs("dust_frames=%d", frames));
  void'($value$plusargs("dust_rows=%d", rows));
  set_backpressure(100, 100, 100, 2, 2);

  for (int c = 0; c < 2; c++) begin
    ctx             = make_ctx(MAX_WIDTH, rows);
    ctx.label_image = 0;
    ctx.relabel     = 0;
    ctx.area_min    = 2;
    program_set(c, 1, ctx);
    select_set(c, 1);
  end

  for (int c = 0; c < CAMERAS; c++) begin
    cams_stall_first[c].delete();
    cams_stall_last[c].delete();
  end
  cams_watch = 1;

  for (int k = 0; k < frames; k++) begin
    usk_tb_frame job;
    job = new_frame(k % 2, 1);
    dust_rows(job);
    job.hblank_min = 32;
    job.hblank_max = 32;
    job.vblank     = 64;
    job.name       = $sformatf("camera %0d dust frame %0d", k % 2, k / 2);
    send(job);
    if (job.model.kept.size() != 0)
      fail($sformatf("%s: the model keeps %0d records, none expected", job.name,
                     job.model.kept.size()));
    jobs.push_back(job);
  end
  wait_done(longint'(frames) * rows * (MAX_WIDTH / 4 + 64) + 200_000, "dust cams");
  cams_watch = 0;
  @(posedge clk);

  // Processing order by last beat, which must alternate
  order = jobs;
  for (int i = 1; i < order.size(); i++) begin
    for (int j = i; j > 0; j--) begin
      usk_tb_frame earlier;
      earlier = order[j-1];
      if (earlier.beat_time[earlier.beat_time.size()-1] <=
          order[j].beat_time[order[j].beat_time.size()-1])
        break;
      order[j-1] = order[j];
      order[j]   = earlier;
    end
  end
  bpl = order[0].beats_per_line();
  for (int k = 0; k < order.size(); k++) begin
    int n;
    int i;
    n = order[k].beat_time.size();
    last.push_back(order[k].beat_time[n-1]);
    i = 0;
    if (k > 0) while (i < n - 1 && order[k].beat_time[i] <= last[k-1]) i++;
    start.push_back(order[k].beat_time[i]);
    if (i > 8)
      fail($sformatf(
           "dust cams: %s took %0d beats before the previous frame ended, its input buffer holds eight",
           order[k].name,
           i
           ));
    if (k > 0 && order[k].camera == order[k-1].camera)
      fail($sformatf(
           "dust cams: %s follows %s although the other camera waited with a start of frame",
           order[k].name,
           order[k-1].name
           ));
  end

  // Stall cycles late at each switch and inside each granted window, by row
  granted_total = 0;
  foreach (order[k]) begin
    int              c;
    longint unsigned late;
    longint unsigned granted;
    longint unsigned by_row[$];
    c    = order[k].camera;
    late = 0;
    if (k > 0 && start[k] > last[k-1] + 8)
      foreach (cams_stall_first[c][r])
      late += cams_overlap(cams_stall_first[c][r], cams_stall_last[c][r], last[k-1] + 8,
                           start[k] - 1);
    granted = late;
    for (int y = 0; y < rows; y++) begin
      longint unsigned row_first;
      longint unsigned row_last;
      longint unsigned stalled;
      row_first = y == 0 ? start[k] : order[k].beat_time[y*bpl-1] + 1;
      row_last  = order[k].beat_time[(y+1)*bpl-1];
      stalled   = 0;
      foreach (cams_stall_first[c][r])
      stalled += cams_overlap(cams_stall_first[c][r], cams_stall_last[c][r], row_first, row_last);
      by_row.push_back(stalled);
      granted += stalled;
    end
    $display(
        "[%0d] dust cams: %s granted from cycle %0d to %0d, %0d cycles after the last beat before it, %0d input stall cycles, %0d of them late at the switch, by row:%s",
        cycle, order[k].name, start[k], last[k], k > 0 ? start[k] - last[k-1] : 0, granted,
        late, dust_row_list(by_row));
    granted_total += granted;
  end
  $display("[%0d] dust cams: %0d frames, %0d input stall cycles of granted cameras", cycle,
           order.size(), granted_total);

  if (frames_checked[0] + frames_checked[1] != frames)
    fail($sformatf(
         "dust cams: %0d frames checked, %0d sent", frames_checked[0] + frames_checked[1], frames));
  if (granted_total != 0)
    miss("stall", $sformatf(
         "dust cams: %0d input stall cycles of the granted camera at width %0d with 32 cycles of blanking, none allowed",
         granted_total,
         MAX_WIDTH
         ));
  check_error_log("dust cams");
endtask
