// =============================================================================
// usk_tb_tests_pair.svh : components that finish side by side
// =============================================================================

// ===========================================================================
// Patterns
// ===========================================================================
// A shape cell is two rows high and one to three columns wide, cell bit
// 2 * column + row. Every two cells of adjacent columns touch.
function automatic bit pair_connected(int mask, int wide);
  int reached;
  int grown;
  reached = mask & -mask;
  do begin
    grown = reached;
    for (int k = 0; k < 2 * wide; k++) begin
      if (!reached[k]) continue;
      for (int j = 0; j < 2 * wide; j++)
      if (mask[j] && k / 2 - j / 2 <= 1 && j / 2 - k / 2 <= 1) reached |= 1 << j;
    end
  end while (reached != grown);
  return reached == mask;
endfunction

function automatic int pair_shape(int wide);
  int mask;
  do mask = $urandom_range((1 << (2 * wide)) - 1, 1); while (!pair_connected(mask, wide));
  return mask;
endfunction

// Vertical bars on every second column, each 1 to band rows tall and ending
// on the last row of its band, so that all bars of a band end on one row.
// Bands are one empty row apart and alternate between even and odd columns.
function automatic void pair_bars(usk_tb_frame job, int band);
  job.clear();
  for (int top = 0; top + band <= int'(job.height); top += band + 1) begin
    for (int x = (top / (band + 1)) % 2; x < int'(job.width); x += 2) begin
      int tall;
      if ($urandom_range(9, 0) == 0) continue;
      tall = $urandom_range(band, 1);
      for (int y = top + band - tall; y < top + band; y++) job.mark(x, y);
    end
  end
endfunction

// Random connected shapes of one to three columns on bands of two rows,
// one empty column and one empty row apart. The three-column shapes include
// two arms joined below, which merge on the row they end.
function automatic void pair_shapes(usk_tb_frame job);
  job.clear();
  for (int top = 0; top + 2 <= int'(job.height); top += 3) begin
    int x;
    x = $urandom_range(1, 0);
    while (x < int'(job.width)) begin
      int wide;
      int mask;
      wide = $urandom_range(3, 1);
      mask = pair_shape(wide);
      for (int k = 0; k < 2 * wide; k++) if (mask[k]) job.mark(x + k / 2, top + k % 2);
      x += wide + 1;
    end
  end
endfunction

function automatic void pair_fill(usk_tb_frame job, string pattern);
  case (pattern)
    "bars2":  pair_bars(job, 2);
    "bars3":  pair_bars(job, 3);
    "shapes": pair_shapes(job);
    default:  fail($sformatf("pair: no pattern %s", pattern));
  endcase
endfunction

// ===========================================================================
// Fates of neighbours
// ===========================================================================
// Components that end on one row close in the sweep of the row below, left
// to right, so neighbours in that order can finish in one clock. Counted by
// fate: kept and kept, kept and dropped, dropped and kept, dropped and dropped.
longint unsigned pair_fate_counts[4];
string           pair_fate_names [4] = '{
    "kept/kept", "kept/dropped", "dropped/kept", "dropped/dropped"
};

function automatic void pair_count_fates(usk_tb_frame job);
  usk_ref_frame m;
  longint       order[$];
  m = job.model;
  foreach (m.all_comps[i])
  order.push_back((longint'(m.all_comps[i].y_max) << 40) | (longint'(m.all_comps[i].x_min) << 20) |
                  longint'(i));
  order.sort();
  for (int k = 1; k < order.size(); k++) begin
    int first;
    int second;
    first  = int'(order[k-1] & 64'hFFFFF);
    second = int'(order[k] & 64'hFFFFF);
    if (m.all_comps[first].y_max != m.all_comps[second].y_max) continue;
    pair_fate_counts[2*(m.kept_index[first] < 0)+(m.kept_index[second] < 0)]++;
  end
endfunction

function automatic string pair_fates_str();
  string text;
  text = "";
  foreach (pair_fate_counts[k])
  text = {text, k == 0 ? "" : ", ", $sformatf("%s %0d", pair_fate_names[k], pair_fate_counts[k])};
  return text;
endfunction

// ===========================================================================
// Helpers
// ===========================================================================
// Label image on wherever it is built, relabeling off
function automatic usk_ref_ctx pair_ctx(int unsigned width, int unsigned height,
                                        longint unsigned area_min, longint unsigned area_max,
                                        bit border);
  usk_ref_ctx ctx;
  ctx               = make_ctx(width, height);
  ctx.label_image   = limg_allowed();
  ctx.relabel       = 0;
  ctx.area_min      = area_min;
  ctx.area_max      = area_max;
  ctx.border_remove = border;
  return ctx;
endfunction

function automatic string pair_ctx_str(usk_ref_ctx ctx);
  return $sformatf("%0dx%0d min %0d max %0d border %0d%s", ctx.width, ctx.height, ctx.area_min,
                   ctx.area_max, ctx.border_remove, ctx.label_image ? " with label image" : "");
endfunction

// Frame of a pattern on a set that is already selected
task automatic pair_send(int c, int s, string pattern, int unsigned vblank,
                         output usk_tb_frame job);
  job = new_frame(c, s);
  pair_fill(job, pattern);
  job.hblank_min = 32;
  job.hblank_max = 32;
  job.vblank     = vblank;
  job.name       = $sformatf("%s %s", pattern, pair_ctx_str(job.ctx));
  send(job);
  pair_count_fates(job);
endtask

// Rings large enough for a whole frame of 8,192-wide bands
task automatic pair_rings();
  for (int c = 0; c < CAMERAS; c++) program_ring(c, {8'(8'h30 + c), 32'h0}, 16384);
endtask

// Labels of the build, from BUILD[15:8]
task automatic pair_labels(output int unsigned labels);
  logic [31:0] data;
  apb.rd(REG_BUILD, data);
  labels = 1 << data[15:8];
endtask

// Record bursts on the address channel, with the cycles of the last eight
longint unsigned pair_record_aws = 0;
longint unsigned pair_record_times[$];

always @(posedge clk) begin
  int c;
  if (rst_n && m_axi_awvalid && m_axi_awready && m_axi_awid < CAMERAS) begin
    c = m_axi_awid;
    if (ring_size[c] != 0 && m_axi_awaddr >= ring_base[c] &&
        m_axi_awaddr < ring_base[c] + 64 * longint'(ring_size[c])) begin
      pair_record_aws++;
      pair_record_times.push_back(cycle);
      if (pair_record_times.size() > 8) void'(pair_record_times.pop_front());
    end
  end
end

// ===========================================================================
// Mixed fates
// ===========================================================================
// Dense bands whose neighbours end on one row and meet different fates under
// area limits and border removal. With the label image on, the remap table
// must name the records in ring order and give dropped components 0xFFFF.
task automatic pair_fates(); /*verilator no_inline_task*/
  string       patterns [4] = '{"bars3", "shapes", "bars2", "shapes"};
  int unsigned widths   [4] = '{MAX_WIDTH, 2048, 4096, 1024};
  int unsigned heights  [4] = '{11, 23, 14, 17};
  int unsigned mins     [4] = '{2, 2, 0, 3};
  int unsigned maxes    [4] = '{2, 4, 1, 0};
  bit          borders  [4] = '{0, 1, 1, 0};
  usk_ref_ctx  ctx;
  usk_tb_frame job;

  pair_rings();
  set_backpressure(80, 80, 80, 2, 20);
  foreach (pair_fate_counts[k]) pair_fate_counts[k] = 0;
  foreach (patterns[f]) begin
    ctx = pair_ctx(widths[f], heights[f], mins[f], maxes[f], borders[f]);
    program_set(0, 1 + f, ctx);
    select_set(0, 1 + f);
    pair_send(0, 1 + f, patterns[f], 64, job);
    $display("[%0d] pair fates: %s, %0d components, %0d records", cycle, job.name,
             job.model.frame_end.components, job.model.kept.size());
  end
  wait_done(400_000, "pair fates");

  $display("[%0d] pair fates: neighbours ending on one row, %s", cycle, pair_fates_str());
  foreach (pair_fate_counts[k])
  if (pair_fate_counts[k] < 100)
    fail($sformatf("pair fates: only %0d neighbours %s, the frames were meant to have many",
                   pair_fate_counts[k], pair_fate_names[k]));
  if (frames_checked[0] != 4)
    fail($sformatf("pair fates: %0d frames checked of 4", frames_checked[0]));
  if (LIMG_BUILT && limg_frames != 4)
    fail($sformatf("pair fates: %0d label images checked of 4", limg_frames));
  check_error_log("pair fates");
endtask

// ===========================================================================
// Record queue under pressure
// ===========================================================================
// The same bands against a bus that takes a beat on a small share of the
// cycles, so records queue behind the bus and hold the labeler and then the
// input while closes keep arriving. The frames open more components than
// the build has labels, so labels are freed and taken again under pressure.
task automatic pair_pressure(); /*verilator no_inline_task*/
  string           patterns[2] = '{"shapes", "bars3"};
  int unsigned     heights [2] = '{44, 23};
  int unsigned     mins    [2] = '{2, 2};
  int unsigned     maxes   [2] = '{0, 2};
  int unsigned     width;
  int unsigned     bus;
  int unsigned     labels;
  longint unsigned stalls;
  longint unsigned records;
  longint unsigned most;
  usk_ref_ctx      ctx;
  usk_tb_frame     job;

  width = 2048;
  bus   = 15;
  void'($value$plusargs("pair_width=%d", width));
  void'($value$plusargs("pair_bus=%d", bus));
  pair_labels(labels);
  pair_rings();
  set_backpressure(bus, bus, 2 * bus, 10, 60);
  foreach (pair_fate_counts[k]) pair_fate_counts[k] = 0;
  stalls  = cam_stalls(0);
  records = 0;
  most    = 0;
  foreach (patterns[f]) begin
    ctx = pair_ctx(width, heights[f], mins[f], maxes[f], 0);
    program_set(0, 1 + f, ctx);
    select_set(0, 1 + f);
    pair_send(0, 1 + f, patterns[f], 64, job);
    records += job.model.kept.size();
    if (job.model.frame_end.components > most) most = job.model.frame_end.components;
    $display("[%0d] pair pressure: %s, %0d components, %0d records", cycle, job.name,
             job.model.frame_end.components, job.model.kept.size());
  end
  wait_done(400_000, "pair pressure");
  stalls = cam_stalls(0) - stalls;
  set_backpressure(100, 100, 100, 2, 12);

  $display(
      "[%0d] pair pressure: bus %0d%%, %0d records, %0d input stall cycles, at most %0d components in a frame against %0d labels, neighbours ending on one row %s",
      cycle, bus, records, stalls, most, labels, pair_fates_str());
  if (stalls == 0) fail("pair pressure: the input never stalled, so the record queue never filled");
  if (most <= labels)
    fail($sformatf("pair pressure: no frame opened more than the %0d labels of the build", labels));
  if (frames_checked[0] != 2)
    fail($sformatf("pair pressure: %0d frames checked of 2", frames_checked[0]));
  check_error_log("pair pressure");
endtask

// ===========================================================================
// Frame boundaries
// ===========================================================================
// Three cameras with sets of their own send short frames back to back. Each
// frame's last rows end a band, on its last row or the row above, and its
// first row starts one, so a frame end follows a burst of closes and the
// next frame's first components follow it closely.
task automatic pair_frames(); /*verilator no_inline_task*/
  string           patterns[3] = '{"bars2", "shapes", "bars3"};
  int unsigned     widths  [3] = '{1024, 768, 1536};
  int unsigned     heights [3] = '{5, 6, 3};
  int unsigned     mins    [3] = '{2, 2, 2};
  int unsigned     maxes   [3] = '{0, 3, 2};
  bit              borders [3] = '{0, 1, 0};
  bit              images  [3] = '{1, 0, 1};
  int              frames;
  int              switches;
  int              close;
  usk_tb_frame     sent    [$];
  usk_tb_frame     order   [$];

  frames = 6;
  void'($value$plusargs("pair_frames=%d", frames));
  foreach (pair_fate_counts[k]) pair_fate_counts[k] = 0;
  for (int c = 0; c < 3; c++) begin
    usk_ref_ctx ctx;
    ctx             = pair_ctx(widths[c], heights[c], mins[c], maxes[c], borders[c]);
    ctx.label_image = ctx.label_image && images[c];
    program_set(c, 1 + c, ctx);
    select_set(c, 1 + c);
  end
  fork
    begin
      for (int c = 0; c < 3; c++) begin
        automatic int cc = c;
        fork
          for (int k = 0; k < frames; k++) begin
            usk_tb_frame job;
            repeat (1 + 3 * cc) @(posedge clk);
            pair_send(cc, 1 + cc, patterns[cc], $urandom_range(4, 0), job);
            sent.push_back(job);
          end
        join_none
      end
      wait fork;
    end
  join
  wait_done(200_000, "pair frames");

  // Frames in the order they were granted, and switches where the next
  // camera's first beat was taken before the last beat of the frame before
  foreach (sent[i]) begin
    int at;
    at = order.size();
    for (int k = 0; k < order.size(); k++) begin
      if (sent[i].beat_time[0] < order[k].beat_time[0]) begin
        at = k;
        break;
      end
    end
    order.insert(at, sent[i]);
  end
  switches = 0;
  close    = 0;
  for (int k = 1; k < order.size(); k++) begin
    longint unsigned last;
    if (order[k].camera == order[k-1].camera) continue;
    switches++;
    last = order[k-1].beat_time[order[k-1].beat_time.size()-1];
    if (order[k].beat_time[0] < last) close++;
  end
  $display(
      "[%0d] pair frames: %0d frames on three cameras, %0d camera switches, %0d with the next frame waiting, neighbours ending on one row %s",
      cycle, sent.size(), switches, close, pair_fates_str());
  if (close < frames)
    fail($sformatf("pair frames: only %0d of %0d switches had the next frame waiting", close,
                   switches));
  if (frames_checked[0] + frames_checked[1] + frames_checked[2] != 3 * frames)
    fail($sformatf("pair frames: %0d frames checked of %0d",
                   frames_checked[0] + frames_checked[1] + frames_checked[2], 3 * frames));
  check_error_log("pair frames");
endtask

// ===========================================================================
// Uncorrectable errors in the feature store
// ===========================================================================
// An injection into the feature store is armed while a frame's bands are on
// the input. A double-bit error poisons the record whose word was read, and
// the record still goes to the ring of its frame with every record beside it
// exact. A single-bit error is corrected. A clean frame behind each one takes
// an error counted in the cycle of the frame-end record. The first rounds
// keep every component, so the struck record must be seen, and the later
// ones mix fates, where the filter may drop it.
task automatic pair_inject(); /*verilator no_inline_task*/
  int                 rounds;
  int                 struck;
  logic        [31:0] data;
  usk_ref_ctx         ctx;
  usk_tb_frame        job;

  rounds = 6;
  void'($value$plusargs("pair_rounds=%d", rounds));
  ctx = pair_ctx(1024, 20, 0, 0, 0);
  program_set(0, 1, ctx);
  ctx = pair_ctx(1024, 20, 2, 4, 0);
  program_set(0, 2, ctx);
  apb.wr(REG_ERR_IRQ, 3);
  foreach (pair_fate_counts[k]) pair_fate_counts[k] = 0;
  struck = 0;

  for (int round = 0; round < rounds; round++) begin
    bit    double_bit;
    bit    mixed;
    int    bit_a;
    int    bit_b;
    int    arm_row;
    int    bpl;
    int    injected;
    string what;

    double_bit = round % 3 != 2;
    mixed      = round >= rounds / 2;
    bit_a      = $urandom_range(CODEWORD_BITS[MEM_FEATURES] - 1, 0);
    bit_b      = (bit_a + $urandom_range(CODEWORD_BITS[MEM_FEATURES] - 1, 1)) %
        CODEWORD_BITS[MEM_FEATURES];
    arm_row    = $urandom_range(12, 4);
    what       = $sformatf(
        "pair inject %0d, %s bit %0d%s, %s, armed on row %0d",
        round,
        double_bit ? "double" : "single",
        bit_a,
        double_bit ? $sformatf(
            " and %0d", bit_b
        ) : "",
        mixed ? "mixed fates" : "all kept",
        arm_row
    );

    apb.wr(REG_ECC_CORR, 0);
    apb.wr(REG_ECC_UNCORR, 0);
    ecc_corrected_seen   = 0;
    ecc_uncorrected_seen = 0;
    poisoned_seen        = 0;
    apb.wr(REG_INJECT_BITS, {6'b0, 10'(bit_b), 6'b0, 10'(bit_a)});
    select_set(0, mixed ? 2 : 1);

    // Armed once the frame's input reaches a band
    job = new_frame(0, mixed ? 2 : 1);
    pair_fill(job, round % 2 ? "shapes" : "bars3");
    job.ecc_tolerant  = 1;
    job.inject_memory = MEM_FEATURES;
    job.inject_double = double_bit;
    job.name          = what;
    send(job);
    pair_count_fates(job);
    injected = job.seq;
    bpl      = job.beats_per_line();
    while (!job.started) @(posedge clk);
    while (job.beat_time.size() == 0 || job.beat_time[arm_row*bpl] == 0) @(posedge clk);
    apb.wr(REG_INJECT, {27'b0, double_bit, 3'(MEM_FEATURES), 1'b1});
    wait_done(100_000, what);
    apb.rd(REG_INJECT, data);
    if (data[0]) begin
      fail($sformatf("%s: ARM still set after the frame", what));
      apb.wr(REG_INJECT, 0);
    end

    job = new_frame(0, mixed ? 2 : 1);
    pair_fill(job, "bars2");
    job.ecc_tolerant = 1;
    job.name         = {what, ", clean frame"};
    send(job);
    wait_done(100_000, what);

    // Counted once, in the registers and in the frame-end records
    expect_reg(REG_ECC_CORR, '1, double_bit ? 0 : 1, {what, ": ECC_CORR"});
    expect_reg(REG_ECC_UNCORR, '1, double_bit ? 1 : 0, {what, ": ECC_UNCORR"});
    if (ecc_corrected_seen != (double_bit ? 0 : 1) ||
        ecc_uncorrected_seen != (double_bit ? 1 : 0))
      fail($sformatf(
           "%s: frame-end records count %0d corrected and %0d uncorrected errors",
           what,
           ecc_corrected_seen,
           ecc_uncorrected_seen
           ));
    if ((!double_bit || mixed) ? poisoned_seen > (double_bit ? 1 : 0) : poisoned_seen != 1)
      fail($sformatf("%s: %0d poisoned records", what, poisoned_seen));
    struck += poisoned_seen;
    $display("[%0d] %s: %0d poisoned records", cycle, what, poisoned_seen);
    if (double_bit) expect_error(ERR_ECC_DOUBLE, 0, injected, MEM_FEATURES);
    check_error_log(what);
  end
  $display("[%0d] pair inject: %0d rounds, %0d poisoned records, neighbours ending on one row %s",
           cycle, rounds, struck, pair_fates_str());
endtask

// ===========================================================================
// Reset among finishing components
// ===========================================================================
// Reset is applied once records of a dense frame leave back to back, eight
// within 64 cycles, so components are finishing back to back at that moment.
// The set keeps its fields through reset but not the label image option, so
// the first frame after it runs on the kept set without the label image, and
// the second on a set written again with it.
task automatic pair_reset(); /*verilator no_inline_task*/
  int rounds;

  rounds = 3;
  void'($value$plusargs("pair_rounds=%d", rounds));
  for (int round = 0; round < rounds; round++) begin
    int                     c;
    int                     checked;
    int unsigned            held;
    int unsigned            wanted;
    longint unsigned        first;
    longint unsigned        start;
    logic            [31:0] data;
    string                  what;
    usk_ref_ctx             ctx;
    usk_ref_ctx             kept;
    usk_tb_frame            job;

    c    = 2 * (round % 2);
    what = $sformatf("pair reset %0d", round);
    pair_rings();
    set_backpressure(80, 80, 80, 2, 20);
    ctx = pair_ctx(4096, 23, 2, 2, round % 2);
    program_set(c, 1, ctx);
    select_set(c, 1);
    pair_send(c, 1, round % 2 ? "shapes" : "bars3", 64, job);

    // Into the record bursts of a band
    wanted = $urandom_range(600, 40);
    first  = pair_record_aws;
    start  = cycle;
    forever begin
      @(posedge clk);
      if (pair_record_aws - first >= wanted && pair_record_times.size() == 8 &&
          cycle - pair_record_times[0] <= 64)
        break;
      if (cycle - start > 200_000) begin
        fail($sformatf("%s: %0d record bursts, never eight within 64 cycles past %0d", what,
                       pair_record_aws - first, wanted));
        break;
      end
    end
    held = $urandom_range(6, 1);
    $display("[%0d] %s: reset after %0d record bursts of %s, held %0d cycles", cycle, what,
             pair_record_aws - first, job.name, held);
    kept = sets[c][1].copy();
    pause_readers(1);
    rst_n <= 1'b0;
    cams_flush();
    repeat (held) @(posedge clk);
    clear_state();
    rst_n <= 1'b1;
    @(posedge clk);

    // Reset values, and the set as kept
    expect_reg(REG_CTRL, '1, 0, {what, ": CTRL"});
    expect_reg(REG_STATUS, '1, 0, {what, ": STATUS"});
    expect_reg(REG_ERR_IRQ, '1, 0, {what, ": ERR_IRQ"});
    expect_reg(REG_ERRLOG_COUNT, '1, 0, {what, ": ERRLOG_COUNT"});
    expect_reg(REG_ECC_UNCORR, '1, 0, {what, ": ECC_UNCORR"});
    for (int k = 0; k < CAMERAS; k++) begin
      expect_reg(cam_reg(k, RING_HEAD), '1, 0, {what, ": RING_HEAD"});
      expect_reg(cam_reg(k, CAM_SEQ), '1, 0, {what, ": CAM_SEQ"});
      expect_reg(cam_reg(k, CAM_FRAMES), '1, 0, {what, ": CAM_FRAMES"});
      expect_reg(cam_reg(k, CAM_STATUS), '1, 0, {what, ": CAM_STATUS"});
    end
    expect_reg(set_reg(c, 1, SET_AREA_MIN), '1, 32'(kept.area_min), {what, ": SET_AREA_MIN"});
    expect_reg(set_reg(c, 1, SET_AREA_MAX), '1, 32'(kept.area_max), {what, ": SET_AREA_MAX"});
    expect_reg(set_reg(c, 1, SET_OPTIONS), '1, {31'b0, kept.border_remove},
               {what, ": SET_OPTIONS"});

    // Clean frames, the first on the kept set
    program_defaults();
    pair_rings();
    sets[c][1]             = kept.copy();
    sets[c][1].label_image = 0;
    sets[c][1].relabel     = 0;
    pause_readers(0);
    checked = frames_checked[c];
    select_set(c, 1);
    pair_send(c, 1, round % 2 ? "bars3" : "shapes", 64, job);
    program_set(c, 2, kept);
    select_set(c, 2);
    pair_send(c, 2, "bars2", 64, job);
    wait_done(200_000, what);
    if (frames_checked[c] != checked + 2)
      fail($sformatf("%s: %0d frames checked after reset of 2", what, frames_checked[c] - checked));
    apb.rd(cam_reg(c, CAM_FRAMES), data);
    if (data != 2) fail($sformatf("%s: CAM_FRAMES reads %0d after two frames", what, data));
    check_error_log(what);
  end
  set_backpressure(100, 100, 100, 2, 12);
endtask

// ===========================================================================
// Entry
// ===========================================================================
task automatic test_pair();
  string which;
  which = "fates";
  void'($value$plusargs("pair_case=%s", which));
  case (which)
    "fates":    pair_fates();
    "pressure": pair_pressure();
    "frames":   pair_frames();
    "inject":   pair_inject();
    "reset":    pair_reset();
    default:    fail($sformatf("pair: no case %s", which));
  endcase
endtask
