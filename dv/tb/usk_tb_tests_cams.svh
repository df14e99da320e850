// =============================================================================
// usk_tb_tests_cams.svh : four cameras back to back at full rate
// =============================================================================

// ===========================================================================
// Input stall watch
// ===========================================================================
// Runs of stall cycles (TVALID high, TREADY low) per camera, first and last
// cycle of each, counted like the scoreboard's cycle and the cameras' beat times
bit              cams_watch = 0;
bit              cams_stalled    [CAMERAS];
longint unsigned cams_stall_open [CAMERAS];
longint unsigned cams_stall_first[CAMERAS] [$];
longint unsigned cams_stall_last [CAMERAS] [$];

always @(posedge clk) begin
  for (int c = 0; c < CAMERAS; c++) begin
    if (cams_watch && rst_n && s_axis_tvalid[c] && !s_axis_tready[c]) begin
      if (!cams_stalled[c]) cams_stall_open[c] = cycle;
      cams_stalled[c] = 1;
    end else if (cams_stalled[c]) begin
      cams_stall_first[c].push_back(cams_stall_open[c]);
      cams_stall_last[c].push_back(cycle - 1);
      cams_stalled[c] = 0;
    end
  end
end

// ===========================================================================
// Frames and plans
// ===========================================================================
usk_tb_frame cams_frames        [      $];
int          cams_plan          [CAMERAS] [$];
int unsigned cams_spacing = 400;
longint      cams_slots         [CAMERAS];
int          cams_previous_set  [CAMERAS];

// Rectangles with holes, square rings and diagonal chains on a quiet
// background, one shape per cams_spacing pixels
function automatic void cams_fill(usk_tb_frame job);
  int count;
  job.clear();
  count = int'(job.width * job.height / cams_spacing);
  repeat (count) begin
    int kind;
    int x0;
    int y0;
    int size;
    kind = $urandom_range(2, 0);
    x0   = $urandom_range(job.width - 1, 0);
    y0   = $urandom_range(job.height - 1, 0);
    case (kind)
      0: begin
        int bw;
        int bh;
        bw = $urandom_range(24, 1);
        bh = $urandom_range(8, 1);
        for (int y = y0; y < y0 + bh; y++)
        for (int x = x0; x < x0 + bw; x++) if ($urandom_range(9, 0) != 0) job.mark(x, y);
      end
      1: begin
        size = $urandom_range(16, 4);
        for (int k = 0; k < size; k++) begin
          job.mark(x0 + k, y0);
          job.mark(x0 + k, y0 + size - 1);
          job.mark(x0, y0 + k);
          job.mark(x0 + size - 1, y0 + k);
        end
      end
      default: begin
        int step;
        size = $urandom_range(24, 4);
        step = $urandom_range(1, 0) ? 1 : -1;
        for (int k = 0; k < size; k++) job.mark(x0 + step * k, y0 + k);
      end
    endcase
  end
endfunction

// One camera's frames of the plan, each handed over once the set is selected
task automatic cams_camera(int c);
  for (int k = 0; k < cams_plan[c].size(); k++) begin
    usk_tb_frame job;
    select_set(c, cams_plan[c][k]);

    // Model the cameras' frames on separate clock edges. Under load the
    // simulator fell back to a far slower mode when all four large frames
    // were modelled in one time step.
    repeat (1 + 4 * c) @(posedge clk);
    job = new_frame(c, cams_plan[c][k]);
    cams_fill(job);
    job.hblank_min = 32;
    job.hblank_max = 32;
    job.vblank     = 0;
    job.name       = $sformatf("camera %0d set %0d %0dx%0d", c, job.set, job.width, job.height);
    send(job);
    cams_slots[c] += job.model.kept.size() + HIST_RECORDS + 1;
    cams_frames.push_back(job);
    $display("[%0d] cams: %s handed over, %0d records, %0d end on one row at most", cycle,
             job.name, job.model.kept.size(), most_records_on_one_row(job));
  end
endtask

function automatic longint unsigned cams_overlap(longint unsigned first, longint unsigned last,
                                                 longint unsigned low, longint unsigned high);
  longint unsigned from;
  longint unsigned to;
  from = first > low ? first : low;
  to   = last < high ? last : high;
  return to >= from ? to - from + 1 : 0;
endfunction

// ===========================================================================
// Figures of one run
// ===========================================================================
// Frames are put in processing order by their last beat. A frame's window
// runs from its first beat taken after the previous frame's last beat to its
// own last beat. Beats taken before that sat in its input buffer.
task automatic cams_report(string what);
  usk_tb_frame     order        [      $];
  longint unsigned start        [      $];
  longint unsigned last         [      $];
  int              buffered     [      $];
  longint unsigned enc_first    [      $];
  longint unsigned enc_last     [      $];
  longint unsigned lag_first    [      $];
  longint unsigned lag_last     [      $];
  longint unsigned lag_max;
  longint unsigned first_beat;
  longint unsigned final_beat;
  longint unsigned beats;
  longint unsigned ideal;
  longint unsigned granted      [CAMERAS];
  longint unsigned switching    [CAMERAS];
  longint unsigned waiting      [CAMERAS];
  longint unsigned gap_sum      [string];
  longint unsigned gap_min      [string];
  longint unsigned gap_max      [string];
  int              gap_count    [string];
  bit              have_encoder;
  int              shown;

  // Processing order
  order = cams_frames;
  for (int i = 1; i < order.size(); i++) begin
    for (int j = i; j > 0; j--) begin
      usk_tb_frame a;
      usk_tb_frame b;
      a = order[j-1];
      b = order[j];
      if (a.beat_time[a.beat_time.size()-1] <= b.beat_time[b.beat_time.size()-1]) break;
      order[j-1] = b;
      order[j]   = a;
    end
  end

  // Windows at the input and spans at the run encoder input
  have_encoder = encoder_frames.size() == order.size();
  if (!have_encoder)
    fail($sformatf(
         "%s: the run encoder took %0d frames, %0d were sent",
         what,
         encoder_frames.size(),
         order.size()
         ));
  beats   = 0;
  ideal   = 0;
  lag_max = 0;
  foreach (order[k]) begin
    int n;
    int i;
    n = order[k].beat_time.size();
    last.push_back(order[k].beat_time[n-1]);
    i = 0;
    if (k > 0) while (i < n - 1 && order[k].beat_time[i] <= last[k-1]) i++;
    start.push_back(order[k].beat_time[i]);
    buffered.push_back(i);
    if (i > 8)
      fail($sformatf(
           "%s: %s took %0d beats before the previous frame ended, its input buffer holds eight",
           what,
           order[k].name,
           i
           ));
    beats += n;
    ideal += longint'(order[k].height) * (order[k].beats_per_line() + 32);
    if (have_encoder) begin
      usk_tb_encoder_frame encoder;
      encoder = encoder_frames[k];
      if (encoder.row_end.num() != order[k].height || !encoder.beat_time.exists(
              encoder_key(0, 0)
          )) begin
        fail($sformatf(
             "%s: the run encoder took %0d rows of %s, which has %0d",
             what,
             encoder.row_end.num(),
             order[k].name,
             order[k].height
             ));
        have_encoder = 0;
      end else begin
        enc_first.push_back(encoder.beat_time[encoder_key(0, 0)]);
        enc_last.push_back(encoder.row_end[order[k].height-1]);

        // Lag of the run encoder input behind the block input, row by row
        for (int y = 0; y < int'(order[k].height); y++) begin
          longint unsigned lag;
          lag = encoder.row_end[y] - order[k].beat_time[(y+1)*order[k].beats_per_line()-1];
          if (y == 0) lag_first.push_back(lag);
          if (y == int'(order[k].height) - 1) lag_last.push_back(lag);
          if (lag > lag_max) lag_max = lag;
        end
      end
    end
  end
  first_beat = order[0].beat_time[0];
  final_beat = last[$];

  // Round robin among the cameras whose start of frame was buffered when
  // the frame before ended
  for (int k = 1; k < order.size(); k++) begin
    for (int d = 1; d < CAMERAS; d++) begin
      int c;
      c = (order[k-1].camera + d) % CAMERAS;
      if (c == order[k].camera) break;
      for (int j = k + 1; j < order.size(); j++) begin
        if (order[j].camera == c && order[j].beat_time[0] < last[k-1]) begin
          fail($sformatf(
               "%s: %s was granted after %s while camera %0d waited with a start of frame",
               what,
               order[k].name,
               order[k-1].name,
               c
               ));
          break;
        end
      end
    end
  end

  // Switches by kind. A set change is counted against the camera's own
  // previous frame in this run.
  for (int c = 0; c < CAMERAS; c++) cams_previous_set[c] = -1;
  cams_previous_set[order[0].camera] = order[0].set;
  for (int k = 1; k < order.size(); k++) begin
    string           kind;
    longint unsigned gap;
    usk_tb_frame     earlier;
    usk_tb_frame     later;
    earlier = order[k-1];
    later   = order[k];
    kind    = earlier.camera != later.camera ? "camera" : "same camera";
    if (earlier.width != later.width) kind = {kind, ", width"};
    if (cams_previous_set[later.camera] >= 0 && later.set != cams_previous_set[later.camera])
      kind = {kind, ", set"};
    cams_previous_set[later.camera] = later.set;
    gap                             = start[k] - last[k-1];
    $display(
        "[%0d] %s: switch %0d, %s to %s (%s): %0d cycles from the last beat to the next beat taken, %0d beats of it buffered before, run encoder input idle for %0d cycles, its lag behind the input %0d cycles on the last row and %0d on the next frame's first row",
        cycle, what, k, earlier.name, later.name, kind, gap, buffered[k],
        have_encoder ? enc_first[k] - enc_last[k-1] : 0, have_encoder ? lag_last[k-1] : 0,
        have_encoder ? lag_first[k] : 0);
    if (!gap_count.exists(kind)) begin
      gap_count[kind] = 0;
      gap_sum[kind]   = 0;
      gap_min[kind]   = gap;
      gap_max[kind]   = gap;
    end
    gap_count[kind]++;
    gap_sum[kind] += gap;
    if (gap < gap_min[kind]) gap_min[kind] = gap;
    if (gap > gap_max[kind]) gap_max[kind] = gap;
  end
  foreach (gap_count[kind])
    $display(
        "[%0d] %s: %0d switches of kind %s, %0d min, %0d mean, %0d max cycles",
        cycle,
        what,
        gap_count[kind],
        kind,
        gap_min[kind],
        gap_sum[kind] / gap_count[kind],
        gap_max[kind]
    );

  // Stall cycles split by the granted window
  shown = 0;
  for (int c = 0; c < CAMERAS; c++) begin
    granted[c]   = 0;
    switching[c] = 0;
    waiting[c]   = 0;
    for (int r = 0; r < cams_stall_first[c].size(); r++) begin
      longint unsigned first;
      longint unsigned final_cycle;
      longint unsigned owned;
      longint unsigned gaps;
      first       = cams_stall_first[c][r];
      final_cycle = cams_stall_last[c][r];
      owned       = 0;
      gaps        = 0;
      foreach (order[k]) begin
        if (order[k].camera != c) continue;
        owned += cams_overlap(first, final_cycle, start[k], last[k]);
        if (k > 0) gaps += cams_overlap(first, final_cycle, last[k-1] + 1, start[k] - 1);
      end
      granted[c] += owned;
      switching[c] += gaps;
      waiting[c] += final_cycle - first + 1 - owned - gaps;
      if (owned > 0 && shown++ < 8)
        fail($sformatf(
             "%s: camera %0d stalled for %0d cycles from cycle %0d while its frame was granted",
             what,
             c,
             owned,
             first
             ));
    end
    $display(
        "[%0d] %s: camera %0d input stall cycles: %0d granted, %0d in switches, %0d waiting for the grant",
        cycle, what, c, granted[c], switching[c], waiting[c]);
  end

  $display(
      "[%0d] %s: %0d frames, %0d beats in %0d cycles from the first beat to the last, %.4f pixels per clock, %0d cycles with 32 cycles of blanking per line and no switch cost",
      cycle, what, order.size(), beats, final_beat - first_beat + 1,
      4.0 * beats / real'(final_beat - first_beat + 1), ideal - 32);
  if (have_encoder)
    $display(
        "[%0d] %s: run encoder input at most %0d cycles behind the block input at a row end",
        cycle,
        what,
        lag_max
    );
endtask

// ===========================================================================
// One run of the plan
// ===========================================================================
task automatic cams_run(string what, longint unsigned limit);
  logic [31:0] head  [CAMERAS];
  logic [31:0] frames[CAMERAS];
  logic [31:0] data;

  for (int c = 0; c < CAMERAS; c++) begin
    apb.rd(cam_reg(c, RING_HEAD), head[c]);
    apb.rd(cam_reg(c, CAM_FRAMES), frames[c]);
    cams_slots[c] = 0;
    cams_stall_first[c].delete();
    cams_stall_last[c].delete();
  end
  cams_frames.delete();
  encoder_frames.delete();
  encoder_beat_times = 1;
  cams_watch         = 1;

  fork
    begin
      for (int c = 0; c < CAMERAS; c++) begin
        automatic int cc = c;
        if (cams_plan[c].size() > 0)
          fork
            cams_camera(cc);
          join_none
      end
      wait fork;
    end
  join
  wait_done(limit, what);
  cams_watch = 0;
  @(posedge clk);
  encoder_beat_times = 0;

  cams_report(what);
  encoder_frames.delete();

  // Ring heads, frame counts and drops
  for (int c = 0; c < CAMERAS; c++) begin
    longint unsigned want;
    want = (longint'(head[c][23:0]) + cams_slots[c]) % ring_size[c];
    expect_reg(cam_reg(c, RING_HEAD), 32'hff_ffff, 32'(want), $sformatf(
               "%s: camera %0d ring head", what, c));
    expect_reg(cam_reg(c, CAM_FRAMES), '1, frames[c] + 32'(cams_plan[c].size()), $sformatf(
               "%s: camera %0d frames", what, c));
    expect_reg(cam_reg(c, CAM_DROPS), '1, 0, $sformatf("%s: camera %0d drops", what, c));
  end
endtask

// ===========================================================================
// Test
// ===========================================================================
task automatic test_cams();
  int         width;
  int         narrow;
  int         height;
  int         single_height;
  int         frames;
  int         bus;
  usk_ref_ctx ctx;

  width         = 5120;
  narrow        = 4096;
  height        = 128;
  single_height = 16;
  frames        = 5;
  bus           = 70;
  void'($value$plusargs("cams_width=%d", width));
  void'($value$plusargs("cams_narrow=%d", narrow));
  void'($value$plusargs("cams_height=%d", height));
  void'($value$plusargs("cams_single_height=%d", single_height));
  void'($value$plusargs("cams_frames=%d", frames));
  void'($value$plusargs("cams_spacing=%d", cams_spacing));
  void'($value$plusargs("cams_bus=%d", bus));
  set_backpressure(bus, bus, bus, 2, 40);

  // Sets 1 to 3 for the four cameras, 4 to 6 for one camera alone
  for (int c = 0; c < CAMERAS; c++) begin
    ctx = make_ctx(width, height);
    program_set(c, 1, ctx);
    ctx          = make_ctx(width, height);
    ctx.thr_lo   = 2300;
    ctx.area_min = 2;
    program_set(c, 2, ctx);
    program_set(c, 3, make_ctx(narrow, height));
  end
  program_set(0, 4, make_ctx(width, single_height));
  ctx          = make_ctx(width, single_height);
  ctx.thr_lo   = 2300;
  ctx.area_min = 2;
  program_set(0, 5, ctx);
  program_set(0, 6, make_ctx(narrow, single_height));

  // Four cameras in round robin, the second round with other sets
  for (int c = 0; c < CAMERAS; c++) cams_plan[c].delete();
  for (int k = 0; k < frames; k++) begin
    int c;
    int round;
    c     = k % CAMERAS;
    round = k / CAMERAS;
    cams_plan[c].push_back(round % 2 == 0 ? 1 : (c % 2 == 0 ? 3 : 2));
  end
  cams_run("cams four", 400_000);

  // One camera alone, so its frames follow one another
  if (single_height > 0) begin
    for (int c = 0; c < CAMERAS; c++) cams_plan[c].delete();
    cams_plan[0] = '{4, 4, 5, 6, 4};
    cams_run("cams single", 200_000);
  end
  check_error_log("cams");
endtask
