// =============================================================================
// usk_tb_tests_spec.svh : register, record and ring rules
// =============================================================================

// ===========================================================================
// Codes and state
// ===========================================================================
localparam int SPEC_ERR_EXHAUSTED = 8;
localparam int SPEC_BUS_LIMIT = 16;

// Write bursts of the cameras on the bus, counted only while a test asks
bit              spec_count_on = 0;
longint unsigned spec_aw       [CAMERAS];
longint unsigned spec_b        [CAMERAS];
longint unsigned spec_last_b   [CAMERAS];
int              spec_open_peak = 0;
int              spec_early_publish = 0;
logic            spec_irq_last = 1'b0;

// A camera's publication, seen as irq_cam[0] rising with CAM_IRQ.FRAME
// enabled, is checked against the responses taken in earlier cycles
always @(posedge clk) begin
  if (!rst_n || !spec_count_on) begin
    spec_irq_last <= 1'b0;
  end else begin
    int open;
    if (irq_cam[0] && !spec_irq_last && spec_aw[0] != spec_b[0]) begin
      spec_early_publish++;
      fail($sformatf("camera 0 published with %0d of %0d write bursts unanswered",
                     spec_aw[0] - spec_b[0], spec_aw[0]));
    end
    spec_irq_last <= irq_cam[0];
    if (m_axi_awvalid && m_axi_awready && m_axi_awid < CAMERAS) spec_aw[m_axi_awid]++;
    if (m_axi_bvalid && m_axi_bready && m_axi_bid < CAMERAS) begin
      spec_b[m_axi_bid]++;
      spec_last_b[m_axi_bid] = cycle;
    end
    open = 0;
    for (int c = 0; c < CAMERAS; c++) open += int'(spec_aw[c] - spec_b[c]);
    if (open > spec_open_peak) spec_open_peak = open;
    if (open > SPEC_BUS_LIMIT)
      fail($sformatf("%0d record, label-image and remap bursts outstanding, at most %0d allowed",
                     open, SPEC_BUS_LIMIT));
  end
end

task automatic spec_count_start();
  for (int c = 0; c < CAMERAS; c++) begin
    spec_aw[c]     = 0;
    spec_b[c]      = 0;
    spec_last_b[c] = 0;
  end
  spec_open_peak = 0;
  @(posedge clk);
  spec_count_on = 1;
endtask

// ===========================================================================
// Helpers
// ===========================================================================
// BUILD as the build's options and sizes give it
function automatic logic [31:0] spec_build_value();
  return {
    8'($clog2(MAX_HEIGHT)),
    8'($clog2(MAX_WIDTH)),
    8'($clog2(`USK_LABELS)),
    3'b0,
    RELABEL_BUILT,
    LIMG_BUILT,
    STATS_BUILT,
    MORPH_BUILT,
    GRAY_BUILT
  };
endfunction

// Reset the block and the testbench's view of it, then program the defaults
task automatic spec_reset();
  pause_readers(1);
  rst_n <= 1'b0;
  cams_flush();
  repeat (6) @(posedge clk);
  clear_state();
  rst_n <= 1'b1;
  @(posedge clk);
endtask

task automatic spec_pause_reader(int c);
  reader_pause[c] = 1;
  while (reader_busy[c]) @(posedge clk);
endtask

// Model the frame and hand it over without a scoreboard entry, for a frame
// whose records the test reads itself
task automatic spec_send_unscored(usk_tb_frame job);
  job.seq = next_seq[job.camera];
  next_seq[job.camera]++;
  job.build_model();
  limg_prepare(job);
  cam_push(job);
endtask

// Read one published frame from a paused reader's ring: its component
// records, histogram records and frame-end record
task automatic spec_collect(int c, longint unsigned limit, string what,
                            output usk_ref_comp_t recs[$], output usk_ref_end_t e,
                            output bit found);
  logic            [ 31:0] data;
  int unsigned             head;
  longint unsigned         start;
  bit              [511:0] slots[$];
  bit                      fresh;

  found = 0;
  recs.delete();
  start = cycle;
  forever begin
    apb.rd(cam_reg(c, RING_HEAD), data);
    head = data[23:0];
    if (head != reader_tail[c]) break;
    if (cycle - start > limit) begin
      fail($sformatf("%s: camera %0d published nothing in %0d cycles", what, c, limit));
      return;
    end
    repeat (50) @(posedge clk);
  end
  mem.unread_to[c] = head;
  while (reader_tail[c] != head) begin
    slots.push_back(mem.read_slot(ring_base[c] + 64 * longint'(reader_tail[c]), fresh));
    if (!fresh)
      fail($sformatf("%s: published slot %0d of camera %0d was not written", what, reader_tail[c], c));
    reader_tail[c] = (reader_tail[c] + 1) % ring_size[c];
  end
  apb.wr(cam_reg(c, RING_TAIL), 32'(reader_tail[c]));
  mem.unread_from[c] = reader_tail[c];

  e = unpack_end(slots[slots.size()-1]);
  if (slots[slots.size()-1][1:0] != 2'd1 ||
      longint'(slots.size()) != longint'(e.records) + HIST_RECORDS + 1) begin
    fail($sformatf("%s: %0d slots published, the last of kind %0d counting %0d records", what,
                   slots.size(), slots[slots.size()-1][1:0], e.records));
    return;
  end
  for (int k = 0; k < int'(e.records); k++) begin
    if (slots[k][1:0] != 2'd0)
      fail($sformatf("%s: record %0d has kind %0d", what, k, slots[k][1:0]));
    recs.push_back(unpack_comp(slots[k]));
  end
  found = 1;
endtask

// Halfword of the memory model, written as software would
function automatic void spec_poke_half(longint unsigned addr, bit [15:0] value);
  longint unsigned word;
  int              lane;
  word = addr >> 4;
  lane = addr % 16;
  if (!mem.mem.exists(word)) mem.mem[word] = '0;
  if (!mem.wmask.exists(word)) mem.wmask[word] = '0;
  mem.mem[word][8*lane+:16] = value;
  mem.wmask[word][lane+:2]  = 2'b11;
endfunction

// Label-image address of pixel i of a frame, counted in raster order
function automatic longint unsigned spec_limg_addr(usk_tb_frame job, int i);
  return job.limg_base + longint'(i / int'(job.width)) * job.limg_stride + 2 * (i % int'(job.width));
endfunction

// ===========================================================================
// LUT addressing and classification codes
// ===========================================================================
// Runs of LUT_DATA writes across the ends of both pages: the address
// carries from page 0 index 4,095 into page 1 index 0 and wraps from page 1
// index 4,095 to page 0 index 0. Every entry the frames look up is written
// by these runs, and each run is preceded by writes of the opposite bits at
// the entries it should reach, so a run that lands elsewhere leaves them
// wrong. Frames whose gray values lie at the ends of the range then look
// the table up under every combination code, codes 5 to 7 included, with
// raw LUT sources of codes 0 and 5 to 7 and any threshold source. In a
// build with morphology, mode 3 passes the pixel.
localparam int SPEC_LUT_EDGE = 4;

function automatic bit [11:0] spec_lut_value();
  return $urandom_range(1, 0) ? 12'($urandom_range(SPEC_LUT_EDGE - 1, 0)) :
      12'(4096 - SPEC_LUT_EDGE + $urandom_range(SPEC_LUT_EDGE - 1, 0));
endfunction

// Write the run from one page's top entries into the next page
task automatic spec_lut_run(int page, string what);
  int index[$];
  int other;
  other = 1 - page;
  index.delete();
  for (int i = 4096 - SPEC_LUT_EDGE; i < 4096; i++) index.push_back(page * 4096 + i);
  for (int i = 0; i < SPEC_LUT_EDGE; i++) index.push_back(other * 4096 + i);

  // Opposite bits first, entry by entry
  foreach (index[k]) begin
    usk_ref_ctx::lut[index[k]/4096][index[k]%4096] = 1'($urandom_range(1, 0));
    apb.wr(REG_LUT_ADDR, index[k]);
    apb.wr(REG_LUT_DATA, {31'b0, !usk_ref_ctx::lut[index[k]/4096][index[k]%4096]});
  end

  // Then the run
  apb.wr(REG_LUT_ADDR, index[0]);
  foreach (index[k]) apb.wr(REG_LUT_DATA, {31'b0, usk_ref_ctx::lut[index[k]/4096][index[k]%4096]});
  expect_reg(REG_LUT_ADDR, '1, 32'(other * 4096 + SPEC_LUT_EDGE), what);
endtask

task automatic test_spec_lut();
  usk_ref_ctx  ctx;
  usk_tb_frame job;
  int          raw_sources[4] = '{0, 5, 6, 7};

  apb.wr(REG_LUT_ADDR, '1);
  expect_reg(REG_LUT_ADDR, '1, 32'h0000_1FFF, "LUT_ADDR with every bit written");
  spec_lut_run(0, "LUT_ADDR after a run from page 0 into page 1");
  spec_lut_run(1, "LUT_ADDR after a run from page 1 around to page 0");
  expect_reg(REG_LUT_DATA, '1, 32'h0, "LUT_DATA read");

  // Every combination code, on both pages
  for (int k = 0; k < 16; k++) begin
    int c;
    int s;
    c             = k % CAMERAS;
    s             = 1 + k / CAMERAS;
    ctx           = make_ctx($urandom_range(48, 9), $urandom_range(5, 2));
    ctx.combine   = k % 8;
    ctx.lut_page  = k / 8;
    ctx.invert    = (k % 3 == 2);
    ctx.thr_src   = $urandom_range(7, 0);
    ctx.lut_src_a = raw_sources[$urandom_range(3, 0)];
    ctx.lut_src_b = $urandom_range(7, 0);
    ctx.thr_lo    = $urandom_range(3000, 0);
    ctx.thr_hi    = $urandom_range(4095, ctx.thr_lo);
    if (GRAY_BUILT) ctx.sobel_shift = $urandom_range(3, 0);
    if (MORPH_BUILT) begin
      random_morph(ctx);
      ctx.morph_mode[k%2] = 3;
    end
    if (selected[c] == s) wait_committed(c);
    program_set(c, s, ctx);
    select_set(c, s);
    job = new_frame(c, s);
    foreach (job.gray[i]) job.gray[i] = spec_lut_value();
    job.vblank = 20;
    job.name = $sformatf("lut codes: combination %0d page %0d sources %0d/%0d %s", ctx.combine,
                         ctx.lut_page, ctx.thr_src, ctx.lut_src_a, morph_str(ctx));
    send(job);
  end
  wait_done(50_000, "spec_lut");
  check_error_log("spec_lut");
endtask

// ===========================================================================
// Publication after the last response
// ===========================================================================
// Write responses are held while a frame of camera 0 is written. RING_HEAD,
// CAM_IRQ.FRAME and the pin must stay put and the slot must stay in use
// until they are released, and no more than 16 bursts may be outstanding.
// The responses then come back slowly, and the pin may rise only after the
// last of them.
task automatic test_spec_publish();
  usk_ref_ctx         ctx;
  usk_tb_frame        job;
  logic        [31:0] head;
  logic        [31:0] data;
  int                 peaks[$];

  ctx = make_ctx(32, 16);
  ctx.label_image = 0;
  program_set(0, 1, ctx);
  select_set(0, 1);
  apb.wr(cam_reg(0, CAM_IRQ), 32'h1F);
  apb.wr(cam_reg(0, CAM_IRQ_EN), 32'h1);
  spec_count_start();

  for (int trial = 0; trial < 3; trial++) begin
    string what;
    what = $sformatf("publish trial %0d", trial);
    apb.rd(cam_reg(0, RING_HEAD), head);
    set_backpressure(100, 100, 0, 2, 12);
    spec_open_peak = 0;
    job = new_frame(0, 1);
    put_dots(job, 24 + 8 * trial);
    job.name = what;
    send(job);
    wait_sent(job, 50_000, what);
    wait_bus_quiet(1500);
    peaks.push_back(spec_open_peak);
    if (mem.outstanding == 0) fail({what, ": no write response held, test too weak"});
    if (spec_open_peak < SPEC_BUS_LIMIT)
      fail($sformatf("%s: only %0d bursts outstanding with %0d records to write, test too weak",
                     what, spec_open_peak, job.model.kept.size() + 1));
    expect_reg(cam_reg(0, RING_HEAD), '1, head, {what, ": RING_HEAD with responses held"});
    expect_reg(cam_reg(0, CAM_IRQ), 32'h1, 32'h0, {what, ": CAM_IRQ.FRAME with responses held"});
    apb.rd(REG_STATUS, data);
    if (data[3:0] == 0) fail({what, ": STATUS shows no slot in use with responses held"});
    if (irq_cam[0] !== 1'b0) fail({what, ": irq_cam[0] high with responses held"});

    // Released slowly, so the last response comes well after the first
    set_backpressure(100, 100, trial == 0 ? 100 : 3, 2, 12);
    wait_irq(0, 50_000, what);
    wait_done(50_000, what);
    expect_reg(REG_STATUS, 32'hF, 32'h0, {what, ": STATUS after publication"});
    apb.wr(cam_reg(0, CAM_IRQ), 32'h1);
    repeat (4) @(posedge clk);
  end
  spec_count_on = 0;
  set_backpressure(100, 100, 100, 2, 12);
  apb.wr(cam_reg(0, CAM_IRQ_EN), 32'h0);
  $display("[%0d] spec_publish: peak outstanding bursts %p, %0d early publications", cycle, peaks,
           spec_early_publish);
  check_error_log("spec_publish");
endtask

// ===========================================================================
// Publication order of two cameras
// ===========================================================================
// Camera 1 sends a frame of one pixel once the frame-end record of camera
// 0's frame of many records is on the bus. Responses come back after random
// latencies of up to 1,200 cycles, so camera 1's can all be in before camera
// 0's last one. Camera 0 must still be published first.
task automatic test_spec_order();
  usk_tb_frame        first;
  usk_tb_frame        second;
  logic        [31:0] head;
  longint unsigned    end_slot;
  int                 contested;

  for (int c = 0; c < 2; c++) begin
    usk_ref_ctx ctx;
    ctx             = make_ctx(c == 0 ? 32 : 4, c == 0 ? 14 : 1);
    ctx.label_image = 0;
    program_set(c, 1, ctx);
    select_set(c, 1);
    apb.wr(cam_reg(c, CAM_IRQ), 32'h1F);
    apb.wr(cam_reg(c, CAM_IRQ_EN), 32'h1);
  end
  spec_count_start();
  set_backpressure(100, 100, 100, 2, 1200);
  contested = 0;
  for (int trial = 0; trial < 3; trial++) begin
    string what;
    what = $sformatf("order trial %0d", trial);
    apb.rd(cam_reg(0, RING_HEAD), head);
    first = new_frame(0, 1);
    put_dots(first, 30);
    first.name = {what, ", many records"};
    send(first);
    end_slot = ring_base[0] + 64 * ((head[23:0] + 30) % ring_size[0]);
    while (!mem.written_at.exists(end_slot)) @(posedge clk);
    second = new_frame(1, 1);
    second.fill_random(0);
    second.put(1, 0, 1);
    second.vblank = 0;
    second.name = {what, ", one record"};
    send(second);
    wait_irq(0, 50_000, what);
    wait_irq(1, 50_000, what);
    repeat (4) @(posedge clk);
    if (spec_last_b[1] < spec_last_b[0]) contested++;
    $display("[%0d] %s: last responses at %0d and %0d, published at %0d and %0d", cycle, what,
             spec_last_b[0], spec_last_b[1], seen_cam_rise[0], seen_cam_rise[1]);
    if (seen_cam_rise[1] < seen_cam_rise[0])
      fail($sformatf("%s: camera 1 published at %0d, before camera 0 at %0d", what,
                     seen_cam_rise[1], seen_cam_rise[0]));
    wait_done(50_000, what);
    for (int c = 0; c < 2; c++) apb.wr(cam_reg(c, CAM_IRQ), 32'h1);
    repeat (4) @(posedge clk);
  end
  spec_count_on = 0;
  set_backpressure(100, 100, 100, 2, 12);
  for (int c = 0; c < 2; c++) apb.wr(cam_reg(c, CAM_IRQ_EN), 32'h0);
  if (contested == 0) fail("spec_order: camera 1 never had its responses first, test too weak");
  check_error_log("spec_order");
endtask

// ===========================================================================
// Restart while an earlier frame waits for publication
// ===========================================================================
// Camera 0's frame of 30 records gets its responses 1,500 cycles or more
// after each write, so the two one-pixel frames of camera 1 that follow it
// wait for its publication. The first of them is written without error and
// the record of the second meets SLVERR, which halts the ring. RESTART comes
// while both still hold their slots: the first will still be published and
// is kept, and the second is dropped, counted and logged as RESTART_DROP.
task automatic test_spec_wait();
  usk_tb_frame        waiting;
  usk_tb_frame        kept;
  usk_tb_frame        hit;
  usk_tb_frame        job;
  logic        [31:0] head   [2];
  logic        [31:0] data;
  longint unsigned    addr;

  for (int c = 0; c < 2; c++) begin
    usk_ref_ctx ctx;
    ctx             = make_ctx(c == 0 ? 32 : 4, c == 0 ? 14 : 1);
    ctx.label_image = 0;
    program_set(c, 1, ctx);
    select_set(c, 1);
    apb.rd(cam_reg(c, RING_HEAD), head[c]);
  end
  apb.wr(cam_reg(0, CAM_IRQ), 32'h1F);
  apb.wr(cam_reg(0, CAM_IRQ_EN), 32'h1);

  // Slow responses for camera 0's frame, quick ones after its frame end
  set_backpressure(100, 100, 100, 1500, 2000);
  waiting = new_frame(0, 1);
  put_dots(waiting, 30);
  waiting.name = "answered late";
  send(waiting);
  addr = ring_base[0] + 64 * ((head[0][23:0] + 30) % ring_size[0]);
  while (!mem.written_at.exists(addr)) @(posedge clk);
  set_backpressure(100, 100, 100, 2, 12);

  kept = new_frame(1, 1);
  kept.fill_random(0);
  kept.put(1, 0, 1);
  kept.vblank = 0;
  kept.name   = "written before the error";
  send(kept);
  hit = new_frame(1, 1);
  hit.fill_random(0);
  hit.put(2, 0, 1);
  hit.may_drop  = 1;
  hit.must_drop = 1;
  hit.name      = "halted by its record";
  addr          = ring_base[1] + 64 * ((head[1][23:0] + 2) % ring_size[1]);
  mem.add_error_range(addr, addr + 63, 2'b10, 1);
  send(hit);
  expect_error(ERR_SLVERR, 1, hit.seq, 0);
  expect_error(ERR_RESTART_DROP, 1, hit.seq, 0);
  poll_reg(cam_reg(1, CAM_STATUS), 32'h1, 32'h1, 20_000, "spec_wait halt");
  apb.rd(cam_reg(1, RING_HEAD), data);
  if (data !== head[1] || irq_cam[0] !== 1'b0)
    fail("spec_wait: a frame was published before the restart, test too weak");
  apb.wr(cam_reg(1, CAM_CTRL), 32'h3);
  if (irq_cam[0] !== 1'b0) fail("spec_wait: camera 0 published before the restart, test too weak");

  // The kept frame is published behind camera 0's, the other is dropped,
  // and the next frame reports the drop
  job = new_frame(1, 1);
  job.fill_random(0);
  job.put(3, 0, 1);
  job.name = "after the restart";
  send(job);
  wait_done(50_000, "spec_wait");
  expect_reg(cam_reg(1, CAM_DROPS), '1, 1, "spec_wait: CAM_DROPS");
  expect_reg(cam_reg(1, CAM_IRQ), 32'h2, 32'h2, "spec_wait: CAM_IRQ.DROP");
  apb.wr(cam_reg(0, CAM_IRQ_EN), 32'h0);
  check_error_log("spec_wait");
endtask

// ===========================================================================
// RESTART of a ring that is not halted
// ===========================================================================
// Four cameras stream while CAM_CTRL is written with ENABLE and RESTART
// every few cycles. No ring is halted, so every restart is ignored: every
// frame is published, and nothing is dropped, halted or logged.
task automatic test_spec_restart();
  bit          stop;
  int          writes;
  int          busy_writes;
  logic [31:0] data;

  stop        = 0;
  writes      = 0;
  busy_writes = 0;
  set_backpressure(70, 70, 30, 2, 60);
  fork
    while (!stop) begin
      for (int c = 0; c < CAMERAS; c++) apb.wr(cam_reg(c, CAM_CTRL), 32'h3);
      writes += CAMERAS;
      apb.rd(REG_STATUS, data);
      if (data[3:0] != 0) busy_writes += CAMERAS;
      repeat ($urandom_range(40, 4)) @(posedge clk);
    end
  join_none
  fork
    begin
      for (int c = 0; c < CAMERAS; c++) begin
        automatic int cc = c;
        fork
          for (int k = 0; k < 4; k++)
          send_random(cc, 1 + k, $urandom_range(96, 16), $urandom_range(12, 3));
        join_none
      end
      wait fork;
    end
  join
  for (int c = 0; c < CAMERAS; c++) while (!cam_idle(c)) @(posedge clk);
  stop = 1;
  set_backpressure(100, 100, 100, 2, 12);
  wait_done(100_000, "spec_restart");
  $display("[%0d] spec_restart: %0d RESTART writes, %0d with a slot in use", cycle, writes,
           busy_writes);
  if (busy_writes == 0) fail("spec_restart: no RESTART met a frame in flight, test too weak");
  check_error_log("spec_restart");
  for (int c = 0; c < CAMERAS; c++) begin
    string what;
    what = $sformatf("spec_restart camera %0d", c);
    expect_reg(cam_reg(c, CAM_DROPS), '1, 0, {what, ": CAM_DROPS"});
    expect_reg(cam_reg(c, CAM_STATUS), '1, 0, {what, ": CAM_STATUS"});
    expect_reg(cam_reg(c, CAM_IRQ), 32'h6, 0, {what, ": CAM_IRQ.DROP and HALT"});
    expect_reg(cam_reg(c, CAM_CTRL), '1, 32'h1, {what, ": CAM_CTRL"});
    expect_reg(cam_reg(c, CAM_FRAMES), '1, next_seq[c], {what, ": CAM_FRAMES"});
  end
endtask

// ===========================================================================
// Registers of the build
// ===========================================================================
localparam int SPEC_RELABEL_REGS = 5;

// Camera registers that every build maps, with those of the label image
task automatic spec_camera_offsets(output logic [15:0] offsets[$]);
  offsets = '{
      CAM_CTRL,
      CAM_SELECT,
      RING_BASE_LO,
      RING_BASE_HI,
      RING_SIZE,
      RING_HEAD,
      RING_TAIL,
      CAM_STATUS,
      CAM_IRQ,
      CAM_IRQ_EN,
      CAM_FRAMES,
      CAM_DROPS,
      CAM_TRUNCS,
      CAM_SEQ
  };
  if (LIMG_BUILT)
    for (logic [15:0] offset = LIMG_BASE_LO; offset <= REMAP_BASE_HI; offset += 4)
    offsets.push_back(offset);
endtask

task automatic spec_snapshot(output logic [31:0] values[$]);
  logic [15:0] offsets[$];
  logic [31:0] data;
  values.delete();
  spec_camera_offsets(offsets);
  for (int c = 0; c < CAMERAS; c++)
  foreach (offsets[k]) begin
    apb.rd(cam_reg(c, offsets[k]), data);
    values.push_back(data);
  end
  apb.rd(REG_CTRL, data);
  values.push_back(data);
  apb.rd(REG_ERR_IRQ_EN, data);
  values.push_back(data);
  apb.rd(REG_LUT_ADDR, data);
  values.push_back(data);
endtask

// BUILD, reserved bits of the global and camera registers, the relabel
// registers where they are built and their refusal where they are not, the
// option bits of SET_OPTIONS, and the options and fields of a set through a
// reset, after which a frame of that set has no label image and no job.
task automatic test_spec_regs();
  logic [15:0] relabel_offsets[SPEC_RELABEL_REGS] = '{
      FINAL_BASE_LO,
      FINAL_BASE_HI,
      FINAL_STRIDE,
      RELABEL_STATUS,
      RELABEL_DROPS
  };
  logic [31:0] relabel_masks[SPEC_RELABEL_REGS] = '{
      32'hFFFF_FFC0,
      32'h0000_00FF,
      32'h00FF_FFC0,
      32'h0000_0000,
      32'h0000_0000
  };
  logic [31:0] written[CAMERAS][SPEC_RELABEL_REGS];
  logic [31:0] data;
  logic [31:0] first_values[$];
  logic [31:0] last_values[$];
  bit          err;
  usk_ref_ctx  ctx;
  usk_ref_ctx  kept;
  usk_tb_frame job;

  // Options and sizes of the build
  expect_reg(REG_BUILD, '1, spec_build_value(), "BUILD");

  // Reserved bits of global and camera registers
  apb.wr(REG_CTRL, '1);
  expect_reg(REG_CTRL, '1, 32'h1, "CTRL with every bit written");
  apb.wr(REG_LUT_ADDR, '1);
  expect_reg(REG_LUT_ADDR, '1, 32'h0000_1FFF, "LUT_ADDR with every bit written");
  apb.wr(REG_LUT_ADDR, 0);
  for (int c = 0; c < CAMERAS; c++) begin
    apb.wr(cam_reg(c, CAM_CTRL), '1);
    expect_reg(cam_reg(c, CAM_CTRL), '1, 32'h1, "CAM_CTRL with every bit written");
    apb.wr(cam_reg(c, CAM_IRQ_EN), '1);
    expect_reg(cam_reg(c, CAM_IRQ_EN), '1, RELABEL_BUILT ? 32'h1F : 32'hF,
               "CAM_IRQ_EN with every bit written");
    apb.wr(cam_reg(c, CAM_IRQ_EN), 0);
  end

  if (RELABEL_BUILT) begin
    // Reset values, then values read back once every camera is written
    for (int c = 0; c < CAMERAS; c++)
    for (int k = 0; k < SPEC_RELABEL_REGS; k++)
    expect_reg(cam_reg(c, relabel_offsets[k]), '1, 0, $sformatf(
               "camera %0d register %h after reset", c, relabel_offsets[k]));
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < CAMERAS; c++)
      for (int k = 0; k < SPEC_RELABEL_REGS; k++) begin
        written[c][k] = round == 0 ? '1 : (round == 1 ? '0 : $urandom);
        apb.write(cam_reg(c, relabel_offsets[k]), written[c][k], err);
        if (err)
          fail($sformatf("write to camera %0d register %h answered PSLVERR", c, relabel_offsets[k]));
      end
      for (int c = 0; c < CAMERAS; c++)
      for (int k = 0; k < SPEC_RELABEL_REGS; k++)
      expect_reg(cam_reg(c, relabel_offsets[k]), '1, written[c][k] & relabel_masks[k],
                 $sformatf("camera %0d register %h after %h", c, relabel_offsets[k], written[c][k]));
    end
    for (int c = 0; c < CAMERAS; c++) apb.wr(cam_reg(c, FINAL_STRIDE), 32'h0000_1240);
  end else begin
    // Not built: refused, and no other register changes
    spec_snapshot(first_values);
    for (int c = 0; c < CAMERAS; c++)
    for (int k = 0; k < SPEC_RELABEL_REGS; k++) begin
      apb.read(cam_reg(c, relabel_offsets[k]), data, err);
      if (!err) fail($sformatf("read of camera %0d register %h answered OKAY without RELABEL", c,
                               relabel_offsets[k]));
      apb.write(cam_reg(c, relabel_offsets[k]), '1, err);
      if (!err) fail($sformatf("write to camera %0d register %h answered OKAY without RELABEL", c,
                               relabel_offsets[k]));
    end
    spec_snapshot(last_values);
    foreach (first_values[i])
    if (last_values[i] !== first_values[i])
      fail($sformatf("register %0d of the snapshot reads %h after the refused writes, %h before",
                     i, last_values[i], first_values[i]));
  end

  // SET_OPTIONS: bit 1 as written, bit 2 only with RELABEL
  for (int value = 0; value < 8; value++) begin
    apb.wr(set_reg(2, 6, SET_OPTIONS), value);
    expect_reg(set_reg(2, 6, SET_OPTIONS), '1, RELABEL_BUILT ? value : value & 3, $sformatf(
               "SET_OPTIONS after %0d", value));
  end

  // A set with every option, through a reset
  ctx               = make_ctx(48, 6);
  ctx.area_min      = 2;
  ctx.border_remove = 1;
  ctx.label_image   = 1;
  ctx.relabel       = 1;
  program_set(2, 6, ctx);
  expect_reg(set_reg(2, 6, SET_OPTIONS), '1, RELABEL_BUILT ? 32'h7 : 32'h3, "SET_OPTIONS before reset");
  spec_reset();
  expect_reg(set_reg(2, 6, SET_OPTIONS), '1, 32'h1, "SET_OPTIONS after reset");
  expect_reg(set_reg(2, 6, SET_AREA_MIN), '1, 32'h2, "SET_AREA_MIN after reset");
  expect_reg(set_reg(2, 6, SET_FRAME_SIZE), '1, 32'h0006_0030, "SET_FRAME_SIZE after reset");
  if (RELABEL_BUILT)
    for (int c = 0; c < CAMERAS; c++)
    for (int k = 0; k < SPEC_RELABEL_REGS; k++)
    expect_reg(cam_reg(c, relabel_offsets[k]), '1, 0, $sformatf(
               "camera %0d register %h after a second reset", c, relabel_offsets[k]));
  program_defaults();
  pause_readers(0);

  // The set as kept: no label image, no job
  kept             = ctx.copy();
  kept.label_image = 0;
  kept.relabel     = 0;
  sets[2][6]       = kept;
  select_set(2, 6);
  job = new_frame(2, 6);
  job.fill_blobs(8);
  job.name = "set kept through reset";
  send(job);
  wait_done(50_000, "spec_regs");
  check_error_log("spec_regs");
endtask

// ===========================================================================
// Label exhaustion
// ===========================================================================
// Row 0 holds more one-pixel components than the build has labels, so the
// labeler runs out of labels on row 0. Shapes on rows 5 to 8 end below that
// row, so their records must carry the overflowed flag. The frame-end record
// reports the overflow, the unlabeled pixels close the pixel sum, and the
// label image, where it is built, is not valid, so its relabel job ends
// INVALID without a bus access.
task automatic test_spec_exhaust();
  usk_ref_ctx             ctx;
  usk_tb_frame            job;
  usk_ref_frame           m;
  usk_ref_comp_t          recs      [$];
  usk_ref_end_t           e;
  bit                     found;
  int                     labels;
  int                     width;
  int                     row0;
  longint unsigned        area_sum;
  bit                     matched   [int];
  logic            [31:0] data;
  bit              [15:0] value;
  string                  what;

  apb.rd(REG_BUILD, data);
  labels = 1 << data[15:8];
  if (labels > 2048) begin
    fail($sformatf("spec_exhaust: needs a build of at most 2,048 labels, this one has %0d", labels));
    return;
  end
  width           = 2 * (labels + 76);
  ctx             = make_ctx(width, 10);
  ctx.label_image = LIMG_BUILT;
  ctx.relabel     = RELABEL_BUILT;
  relabel_start();
  program_set(0, 1, ctx);
  select_set(0, 1);
  job = new_frame(0, 1);
  job.clear();
  for (int x = 0; x < width; x += 2) job.mark(x, 0);
  for (int y = 5; y <= 7; y++) begin
    job.mark(100, y);
    job.mark(700, y);
    job.mark(width - 9, y);
    job.mark(300, y);
    job.mark(306, y);
  end
  for (int x = 300; x <= 306; x++) job.mark(x, 8);
  job.hblank_min = 32;
  job.hblank_max = 32;
  job.vblank     = 40;
  job.name       = $sformatf("%0d dots on row 0 with %0d labels", width / 2, labels);
  what           = "spec_exhaust";

  spec_pause_reader(0);
  job.relabel_checked = 1;
  spec_send_unscored(job);
  m = job.model;
  expect_error(SPEC_ERR_EXHAUSTED, 0, job.seq, 0);
  if (job.relabel_on) mem.areas[job.final_area].forbidden = 1;
  spec_collect(0, 200_000, what, recs, e, found);
  reader_pause[0] = 0;
  if (!found) return;
  job.ids_seen          = e.ids;
  job.relabel_published = 1;
  $display("[%0d] %s: %s: %0d records, %0d components, %0d unlabeled of %0d pixels, status %04h, ids %0d",
           cycle, what, job.name, recs.size(), e.components, e.unlabeled, e.fg_pixels, e.status,
           e.ids);

  // Frame-end record
  if (e.flags != 8'd1 || e.reserved_flags != 0 || !e.reserved_zero)
    fail($sformatf("%s: frame-end flags %02h, reserved %02h", what, e.flags, e.reserved_flags));
  if (e.camera != 0 || e.set != 1 || e.seq != job.seq)
    fail($sformatf("%s: frame-end record of camera %0d set %0d seq %0d", what, e.camera, e.set,
                   e.seq));
  if (e.status != ((16'(STATS_BUILT) << ST_HISTOGRAM) | (16'h1 << ST_OVERFLOWED)))
    fail($sformatf("%s: status %04h, expected only the overflow%s", what, e.status,
                   STATS_BUILT ? " and the histogram" : ""));
  if (e.width != width || e.height != 10 || e.last_row != 9)
    fail($sformatf("%s: %0dx%0d to row %0d", what, e.width, e.height, e.last_row));
  if (e.records != recs.size() || e.components != recs.size() || e.filtered != 0)
    fail($sformatf("%s: %0d records, %0d components and %0d filtered with %0d records published",
                   what, e.records, e.components, e.filtered, recs.size()));
  if (e.fg_pixels != m.frame_end.fg_pixels)
    fail($sformatf("%s: %0d foreground pixels, expected %0d", what, e.fg_pixels,
                   m.frame_end.fg_pixels));
  if (e.ecc_corrected != 0 || e.ecc_uncorrected != 0)
    fail($sformatf("%s: ECC counts %0d and %0d", what, e.ecc_corrected, e.ecc_uncorrected));

  // Records: each one a component of the model, flag 5 aside, and every
  // record that ends below row 0 flagged
  area_sum = 0;
  row0     = 0;
  foreach (recs[i]) begin
    usk_ref_comp_t r;
    bit [511:0]    k;
    int            pair;
    r = recs[i];
    area_sum += r.area;
    if (r.y_max == 0) row0++;
    else if (!r.flags[5])
      fail($sformatf("%s: record ending on row %0d lacks the overflowed flag: %s", what, r.y_max,
                     comp_str(r)));
    r.flags[5] = 1'b0;
    k          = comp_key(r);
    pair       = -1;
    foreach (m.all_comps[j])
    if (!matched.exists(j) && comp_key(m.all_comps[j]) == k) begin
      pair = j;
      break;
    end
    if (pair < 0) fail($sformatf("%s: record matches no component: %s", what, comp_str(recs[i])));
    else matched[pair] = 1;
  end
  foreach (m.all_comps[j])
  if (!matched.exists(j) && m.all_comps[j].y_max != 0)
    fail($sformatf("%s: component below row 0 has no record: %s", what, comp_str(m.all_comps[j])));
  if (row0 > labels)
    fail($sformatf("%s: %0d records of row 0 with %0d labels", what, row0, labels));
  if (row0 >= width / 2) fail($sformatf("%s: every dot of row 0 has a record", what));
  if (e.unlabeled == 0 || area_sum + e.unlabeled != e.fg_pixels)
    fail($sformatf("%s: record areas %0d and %0d unlabeled pixels, %0d foreground pixels", what,
                   area_sum, e.unlabeled, e.fg_pixels));

  // Label image: an ID on every labeled pixel, 0xFFFF elsewhere
  if (job.limg_on) begin
    longint unsigned with_id;
    int              shown;
    with_id = 0;
    shown   = 0;
    if (e.ids < recs.size() || e.ids > m.max_ids)
      fail($sformatf("%s: ids %0d with %0d records", what, e.ids, recs.size()));
    for (int y = 0; y < 10; y++)
    for (int x = 0; x < width; x++) begin
      bit written;
      value = mem.read_half(job.limg_base + longint'(y) * job.limg_stride + 2 * x, written);
      if (!written || (!m.fg_map[y*width+x] && value != LIMG_NONE) ||
          (m.fg_map[y*width+x] && value != LIMG_NONE && value >= e.ids)) begin
        if (shown++ < LIMG_SHOWN)
          fail($sformatf("%s: label image pixel (%0d, %0d) %s %h", what, x, y,
                         written ? "holds" : "never written", value));
        else errors++;
      end
      if (value != LIMG_NONE) with_id++;
    end
    if (with_id != area_sum)
      fail($sformatf("%s: %0d label-image pixels hold an ID, %0d pixels have records", what,
                     with_id, area_sum));
  end else if (e.ids != 0) fail($sformatf("%s: ids %0d without a label image", what, e.ids));

  // The job of a frame that ran out of labels finds its label image invalid
  if (job.relabel_on) begin
    relabel_wait_end(job, 100_000, what);
    if (job.relabel_outcome != RL_INVALID)
      fail($sformatf("%s: relabel job ended %s, expected invalid", what,
                     relabel_outcome_str(job.relabel_outcome)));
    relabel_check_access(job);
  end

  // Labels come back for the next frame
  ctx = make_ctx(128, 8);
  program_set(0, 2, ctx);
  select_set(0, 2);
  job = new_frame(0, 2);
  job.fill_blobs(20);
  job.name = "after the exhausted frame";
  send(job);
  wait_done(100_000, what);
  check_error_log(what);
endtask

// ===========================================================================
// Dropped and discarded frames with relabeling on
// ===========================================================================
// Camera 1 relabels every frame. A frame dropped for a full ring, and later
// frames discarded while the ring is halted, are never published and queue
// no job. The dropped frame is then halted by an error on its own label
// image and still holds its slot at the restart, so it is counted once and
// not logged again. Frames discarded while halted that release their slots
// before the restart are not counted at all.
task automatic test_spec_drop();
  usk_ref_ctx             ctx;
  usk_tb_frame            first;
  usk_tb_frame            dropped;
  usk_tb_frame            hit;
  usk_tb_frame            halted;
  usk_tb_frame            job;
  logic            [31:0] head;
  longint unsigned        addr;
  int                     errored;

  relabel_start();
  program_ring(1, {8'h21, 32'h4000_0000}, HIST_RECORDS + 16);
  spec_pause_reader(1);
  ctx = relabel_ctx(64, 8, 1);
  program_set(1, 1, ctx);
  ctx = relabel_ctx(64, 32, 1);
  program_set(1, 2, ctx);

  // A frame that leaves nine slots free, published while the reader stops
  apb.rd(cam_reg(1, RING_HEAD), head);
  select_set(1, 1);
  first = new_frame(1, 1);
  put_dots(first, 5);
  first.name = "before the full ring";
  send(first);
  poll_reg(cam_reg(1, RING_HEAD), '1, (head[23:0] + 6 + HIST_RECORDS) % ring_size[1], 100_000,
           "spec_drop first frame");

  // Dropped for the full ring at its tenth record, well before its label
  // image reaches row 16, where an error halts the ring
  select_set(1, 2);
  dropped = new_frame(1, 2);
  put_dots(dropped, 13);
  dropped.hblank_min = 80;
  dropped.hblank_max = 90;
  dropped.may_drop   = 1;
  dropped.must_drop  = 1;
  dropped.name       = "dropped for a full ring";
  send(dropped);
  addr = dropped.limg_base + 16 * dropped.limg_stride;
  mem.add_error_range(addr, addr + 2 * dropped.width - 1, 2'b10, 1);
  expect_error(ERR_RING_FULL, 1, dropped.seq, 0);
  expect_error(ERR_SLVERR, 1, dropped.seq, 0);
  poll_reg(cam_reg(1, CAM_STATUS), 32'h1, 32'h1, 100_000, "spec_drop halt");
  apb.rd(REG_ERRLOG_HEAD0, head);
  if (head[4:0] != ERR_RING_FULL)
    fail($sformatf("spec_drop: the oldest entry has code %0d at the halt, the drop came later, test too weak",
                   head[4:0]));
  if (dropped.sent) fail("spec_drop: the dropped frame ended before the restart, test too weak");
  apb.wr(cam_reg(1, CAM_CTRL), 32'h3);
  expect_reg(cam_reg(1, CAM_STATUS), 32'h1, 32'h0, "spec_drop: HALTED after the restart");
  wait_sent(dropped, 100_000, "spec_drop");
  repeat (500) @(posedge clk);
  expect_reg(cam_reg(1, CAM_DROPS), '1, 1, "spec_drop: CAM_DROPS after a restart of a dropped frame");
  expect_reg(cam_reg(1, CAM_IRQ), 32'h6, 32'h6, "spec_drop: CAM_IRQ.DROP and HALT");
  reader_pause[1] = 0;

  // Published after the drop, with its job done
  select_set(1, 1);
  job = new_frame(1, 1);
  put_dots(job, 3);
  job.name = "after the restart";
  send(job);
  wait_done(100_000, "spec_drop");

  // DECERR on every record slot of a frame, answered only once all of its
  // records are on the bus, so the ring halts on the first and the others
  // are not logged. Then a frame discarded while halted.
  apb.rd(cam_reg(1, RING_HEAD), head);
  addr = ring_base[1] + 64 * head[23:0];
  if (head[23:0] + 4 > ring_size[1]) fail("spec_drop: the records of the halted frame wrap, test too weak");
  mem.add_error_range(addr, addr + 4 * 64 - 1, 2'b11, 4);
  set_backpressure(100, 100, 0, 2, 12);
  hit = new_frame(1, 1);
  put_dots(hit, 4);
  hit.may_drop  = 1;
  hit.must_drop = 1;
  hit.name      = "halted by its records";
  send(hit);
  expect_error(ERR_DECERR, 1, hit.seq, 0);
  wait_sent(hit, 100_000, "spec_drop");
  wait_bus_quiet(600);
  errored = mem.error_ranges.size() == 0 ? 4 : 4 - mem.error_ranges[0].uses;
  $display("[%0d] spec_drop: %0d record bursts with an error response held", cycle, errored);
  if (errored < 2) fail("spec_drop: fewer than two error responses held, test too weak");
  set_backpressure(100, 100, 100, 2, 12);
  poll_reg(cam_reg(1, CAM_STATUS), 32'h1, 32'h1, 100_000, "spec_drop DECERR halt");
  mem.clear_error_ranges();
  halted = new_frame(1, 1);
  put_dots(halted, 4);
  halted.may_drop  = 1;
  halted.must_drop = 1;
  halted.name      = "discarded while halted";
  send(halted);
  mem.areas[halted.limg_area].forbidden  = 1;
  mem.areas[halted.remap_area].forbidden = 1;
  mem.areas[halted.final_area].forbidden = 1;
  wait_sent(halted, 100_000, "spec_drop");
  poll_reg(REG_STATUS, 32'hF, 32'h0, 100_000, "spec_drop slots released while halted");
  repeat (500) @(posedge clk);
  apb.wr(cam_reg(1, CAM_CTRL), 32'h3);
  job = new_frame(1, 1);
  put_dots(job, 2);
  job.name = "after the second restart";
  send(job);
  wait_done(100_000, "spec_drop");
  expect_reg(cam_reg(1, CAM_DROPS), '1, 1, "spec_drop: CAM_DROPS after frames discarded while halted");
  relabel_end("spec_drop");
  if (relabel_seen[RL_DONE] != 3)
    fail($sformatf("spec_drop: %0d jobs done, expected 3", relabel_seen[RL_DONE]));
endtask

// ===========================================================================
// Edges of the areas a job reads
// ===========================================================================
// The job reads its image up to row last_row and its remap table up to
// ceil(ids / 32) blocks, so a later frame may write right behind either
// without an abort, and a job with no IDs reads no table at all. One block
// or one row further in, the job is aborted.
localparam int SPEC_AREA_WIDTH = 64;
localparam int SPEC_AREA_HEIGHT = 10;
localparam longint unsigned SPEC_AREA_STRIDE = 192;

localparam int SPEC_AFTER_REMAP = 0;
localparam int SPEC_LAST_BLOCK = 1;
localparam int SPEC_AFTER_ROW = 2;
localparam int SPEC_LAST_ROW = 3;
localparam int SPEC_NO_IDS = 4;

task automatic spec_area_case(int placement, string name);
  longint unsigned image;
  longint unsigned remap;
  longint unsigned second_image;
  longint unsigned blocks;
  bit              aborts;
  usk_ref_ctx      ctx;
  usk_tb_frame     first;
  usk_tb_frame     second;
  int unsigned     allowed;

  aborts  = placement == SPEC_LAST_BLOCK || placement == SPEC_LAST_ROW;
  allowed = aborts ? 1 << RL_ABORTED : 1 << RL_DONE;

  // The remap area first, so a later image behind it stays clear of the job's image
  remap = limg_alloc(0, 2 * REMAP_BYTES);
  image = limg_alloc(0, SPEC_AREA_STRIDE * SPEC_AREA_HEIGHT * 4) +
      SPEC_AREA_STRIDE * SPEC_AREA_HEIGHT;
  mem.ar_ready_percent = 0;
  relabel_unfix();
  relabel_fix(0, image, remap, 0, SPEC_AREA_STRIDE);
  ctx = relabel_ctx(SPEC_AREA_WIDTH, SPEC_AREA_HEIGHT, 1);
  if (selected[0] == 5) wait_committed(0);
  program_set(0, 5, ctx);
  select_set(0, 5);
  first = new_frame(0, 5);
  if (placement == SPEC_NO_IDS) first.fill_random(0);
  else first.fill_random(20);
  if (placement == SPEC_AFTER_ROW || placement == SPEC_LAST_ROW) begin
    first.fault       = FAULT_SHORT;
    first.fault_row   = 6;
    first.fault_beats = 5;
  end
  first.relabel_allowed  = allowed;
  first.limg_overwritten = aborts;
  first.name             = {name, ", first"};
  send(first);
  relabel_wait_published(first, 200_000, name);
  blocks = (first.ids_seen + 31) / 32;
  if (placement == SPEC_NO_IDS && first.ids_seen != 0)
    fail($sformatf("%s: %0d IDs in a frame without foreground", name, first.ids_seen));
  if ((placement == SPEC_AFTER_REMAP || placement == SPEC_LAST_BLOCK) && blocks == 0)
    fail($sformatf("%s: no IDs, test too weak", name));

  case (placement)
    SPEC_AFTER_REMAP: second_image = remap + 64 * blocks;
    SPEC_LAST_BLOCK:  second_image = remap + 64 * (blocks - 1);
    SPEC_AFTER_ROW:
    second_image = image + longint'(first.model.frame_end.last_row + 1) * SPEC_AREA_STRIDE;
    SPEC_LAST_ROW:
    second_image = image + longint'(first.model.frame_end.last_row) * SPEC_AREA_STRIDE;
    default:          second_image = remap;
  endcase
  relabel_fix(1, second_image, 0, 0, SPEC_AREA_STRIDE);
  ctx = relabel_ctx(SPEC_AREA_WIDTH, 4, 1);
  if (selected[1] == 5) wait_committed(1);
  program_set(1, 5, ctx);
  select_set(1, 5);
  second = new_frame(1, 5);
  second.fill_blobs(8);
  second.name = {name, ", second"};
  send(second);
  if (aborts) first.relabel_overwriter = second;
  relabel_wait_written(second, 200_000, name);
  wait_sent(second, 200_000, name);
  repeat (100) @(posedge clk);
  mem.ar_ready_percent = 100;
  relabel_wait_end(first, 400_000, name);
  relabel_wait_end(second, 400_000, name);
  $display("[%0d] %s: %0d IDs, %0d rows, second image at %h, first job %s", cycle, name,
           first.ids_seen, first.model.frame_end.last_row + 1, second_image,
           relabel_outcome_str(first.relabel_outcome));
  relabel_unfix();
  wait_done(200_000, name);
endtask

task automatic test_spec_areas();
  relabel_start();
  spec_area_case(SPEC_AFTER_REMAP, "image right after the remap blocks read");
  spec_area_case(SPEC_LAST_BLOCK, "image on the last remap block read");
  spec_area_case(SPEC_AFTER_ROW, "image right after the last row of a cut frame");
  spec_area_case(SPEC_LAST_ROW, "image on the last row of a cut frame");
  spec_area_case(SPEC_NO_IDS, "image at the remap base of a job without IDs");
  relabel_end("spec_areas");
  if (relabel_seen[RL_ABORTED] != 2 || relabel_seen[RL_DONE] != 8)
    fail($sformatf("spec_areas: %0d jobs done and %0d aborted, expected 8 and 2",
                   relabel_seen[RL_DONE], relabel_seen[RL_ABORTED]));
endtask

// ===========================================================================
// Final image of every provisional ID
// ===========================================================================
// A job with many IDs runs first, so the relabel table holds its entries.
// The next frame has few IDs, some of components the filter drops. Once it
// is published, and while its job is held at the read channel, software
// writes into its label image IDs at and past ids, IDs of kept and dropped
// components on background pixels and 0xFFFF on foreground pixels, and
// nonzero entries into its remap table past ids. The final image must
// follow the table of the specification for each pixel as it is then in
// memory.
task automatic test_spec_final();
  usk_ref_ctx             ctx;
  usk_tb_frame            many;
  usk_tb_frame            job;
  usk_ref_frame           m;
  longint unsigned        ids;
  longint unsigned        rows;
  longint unsigned        w;
  longint unsigned        entries;
  int                     background[$];
  int                     foreground[$];
  int                     kept_id;
  int                     dropped_id;
  int                     shown;
  int                     kinds     [4];
  bit                     written;
  bit              [15:0] p;
  bit              [15:0] e;
  bit              [15:0] f;
  bit              [15:0] want;

  relabel_start();

  // Many IDs first
  ctx = relabel_ctx(128, 16, 1);
  program_set(0, 1, ctx);
  select_set(0, 1);
  many = new_frame(0, 1);
  many.fill_random(35);
  many.name = "many IDs";
  send(many);
  relabel_wait_end(many, 400_000, "spec_final");
  if (many.relabel_outcome != RL_DONE)
    fail($sformatf("spec_final: %s ended %s", relabel_what(many),
                   relabel_outcome_str(many.relabel_outcome)));

  // Few IDs, three blobs kept and three specks dropped
  mem.ar_ready_percent = 0;
  ctx                  = relabel_ctx(64, 8, 1);
  ctx.area_min         = 3;
  program_set(0, 2, ctx);
  select_set(0, 2);
  job = new_frame(0, 2);
  job.fill_random(0);
  for (int k = 0; k < 3; k++) begin
    for (int x = 4 + 20 * k; x < 7 + 20 * k; x++) begin
      job.put(x, 2, 1);
      job.put(x, 3, 1);
    end
    job.put(12 + 20 * k, 6, 1);
  end
  job.name            = "few IDs";
  job.relabel_checked = 1;
  send(job);
  relabel_wait_published(job, 200_000, "spec_final");
  m    = job.model;
  ids  = job.ids_seen;
  w    = job.width;
  rows = m.frame_end.last_row + 1;
  if (ids == 0 || ids >= many.ids_seen)
    fail($sformatf("spec_final: %0d IDs after %0d, test too weak", ids, many.ids_seen));

  // IDs of a kept and of a dropped component
  kept_id    = -1;
  dropped_id = -1;
  for (int i = 0; i < int'(ids); i++) begin
    e = mem.read_half(job.remap_base + 2 * i, written);
    if (e == LIMG_NONE) dropped_id = i;
    else kept_id = i;
  end
  if (kept_id < 0 || dropped_id < 0)
    fail($sformatf("spec_final: remap table of %0d IDs lacks a kept or a dropped entry", ids));
  for (int i = 0; i < int'(w * rows); i++)
  if (m.fg_map[i]) foreground.push_back(i);
  else background.push_back(i);
  background.shuffle();
  foreground.shuffle();

  // Label image as software leaves it
  spec_poke_half(spec_limg_addr(job, background[0]), 16'(ids));
  spec_poke_half(spec_limg_addr(job, background[1]), 16'hFFFE);
  spec_poke_half(spec_limg_addr(job, background[2]), 16'(many.ids_seen - 1));
  spec_poke_half(spec_limg_addr(job, background[3]), 16'(ids + 1));
  if (kept_id >= 0) spec_poke_half(spec_limg_addr(job, background[4]), 16'(kept_id));
  if (dropped_id >= 0) spec_poke_half(spec_limg_addr(job, background[5]), 16'(dropped_id));
  spec_poke_half(spec_limg_addr(job, foreground[0]), 16'hFFFF);
  spec_poke_half(spec_limg_addr(job, foreground[1]), 16'(ids));
  for (int k = 6; k < background.size(); k += 7)
  spec_poke_half(spec_limg_addr(job, background[k]), 16'($urandom_range(ids + 16, 0)));

  // Remap entries past ids, to the end of their beat and one beat more
  entries = (ids + 7) / 8 * 8 + 8;
  for (longint unsigned i = ids; i < entries; i++) spec_poke_half(job.remap_base + 2 * i, 16'(i % 3));
  mem.ar_ready_percent = 100;
  relabel_wait_end(job, 400_000, "spec_final");
  if (job.relabel_outcome != RL_DONE)
    fail($sformatf("spec_final: %s ended %s", relabel_what(job),
                   relabel_outcome_str(job.relabel_outcome)));
  relabel_check_access(job);

  // Pixel by pixel, from memory as the job read it
  shown = 0;
  foreach (kinds[k]) kinds[k] = 0;
  for (longint unsigned y = 0; y < rows; y++) begin
    for (longint unsigned x = 0; x < w; x++) begin
      p = mem.read_half(job.limg_base + y * job.limg_stride + 2 * x, written);
      if (p == LIMG_NONE) begin
        want = FINAL_BACKGROUND;
        kinds[0]++;
      end else if (p >= ids) begin
        want = FINAL_DROPPED;
        kinds[1]++;
      end else begin
        e = mem.read_half(job.remap_base + 2 * p, written);
        want = e == LIMG_NONE ? FINAL_DROPPED : e;
        kinds[e == LIMG_NONE ? 2 : 3]++;
      end
      f = mem.read_half(job.final_base + y * job.final_stride + 2 * x, written);
      if (written && f == want) continue;
      if (shown++ < LIMG_SHOWN)
        fail($sformatf("spec_final: pixel (%0d, %0d) with ID %h %s, expected %h", x, y, p,
                       written ? $sformatf("holds %h", f) : "never written", want));
      else errors++;
    end
  end
  $display("[%0d] spec_final: %0d IDs after %0d, pixels of background %0d, past ids %0d, dropped %0d, kept %0d, %0d wrong",
           cycle, ids, many.ids_seen, kinds[0], kinds[1], kinds[2], kinds[3], shown);
  relabel_end("spec_final");
endtask
