// =============================================================================
// usk_tb_tests_meet.svh : resets, interrupts and requests that meet
// =============================================================================

// ===========================================================================
// Port events
// ===========================================================================
// Cycle of the latest error response, counted like the scoreboard's cycle
longint unsigned meet_error_response = 0;

always @(posedge clk) begin
  if (m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00) meet_error_response <= cycle;
end

// ===========================================================================
// Frames driven from the test
// ===========================================================================
// A test that places a frame's first beat on an exact cycle drives the beats
// itself. The camera's own process then stays blocked on its empty queue.
task automatic meet_beat(int c, logic [47:0] data, logic user, logic last,
                         output longint unsigned when);
  case (c)
    0:       cam0.send_beat(data, user, last, when);
    1:       cam1.send_beat(data, user, last, when);
    2:       cam2.send_beat(data, user, last, when);
    default: cam3.send_beat(data, user, last, when);
  endcase
endtask

task automatic meet_blank(int c, int unsigned cycles);
  case (c)
    0:       cam0.blank(cycles);
    1:       cam1.blank(cycles);
    2:       cam2.blank(cycles);
    default: cam3.blank(cycles);
  endcase
endtask

// Rows of a frame with a fixed blanking. A row y with extra[y] > 0 runs that
// many beats long, TLAST on its last one, and extra_lines whole lines without
// a start of frame follow the frame.
task automatic meet_drive(usk_tb_frame job, input int extra[$], input int extra_lines);
  int                     bpl;
  int                     count;
  longint unsigned        when;
  logic            [47:0] data;

  bpl           = job.beats_per_line();
  job.beat_time = new[bpl * job.height];
  job.started   = 1;
  for (int y = 0; y < int'(job.height); y++) begin
    count = bpl + (y < extra.size() ? extra[y] : 0);
    for (int b = 0; b < count; b++) begin
      for (int lane = 0; lane < 4; lane++)
      data[12*lane+:12] = (b < bpl) ? job.pixel(4 * b + lane, y) : 12'($urandom_range(4095, 0));
      meet_beat(job.camera, data, y == 0 && b == 0, b == count - 1, when);
      if (b < bpl) job.beat_time[y*bpl+b] = when;
    end
    meet_blank(job.camera, job.hblank_min);
  end

  for (int line = 0; line < extra_lines; line++) begin
    for (int b = 0; b < bpl; b++) begin
      data = {$urandom, $urandom};
      meet_beat(job.camera, data, 1'b0, b == bpl - 1, when);
    end
    meet_blank(job.camera, job.hblank_min);
  end
  job.sent = 1;
endtask

// Expected records of a frame that the test drives itself
task automatic meet_expect(usk_tb_frame job);
  job.seq = next_seq[job.camera];
  next_seq[job.camera]++;
  job.build_model();
  expected[job.camera].push_back(job);
  limg_prepare(job);
endtask

// ===========================================================================
// Helpers
// ===========================================================================
// Interrupt pin edge that follows a register write, in cycles from the
// write's first access cycle. 0 when the pin did not move.
task automatic meet_pin_delay(logic [15:0] addr, logic [31:0] data, int which, bit rise,
                              output int delay);
  longint unsigned earlier;
  longint unsigned after;
  bit              err;
  if (which < 0) earlier = rise ? seen_err_rise : seen_err_fall;
  else earlier = rise ? seen_cam_rise[which] : seen_cam_fall[which];
  apb.write(addr, data, err);
  if (err) fail($sformatf("write %h to %h answered PSLVERR", data, addr));
  repeat (8) @(posedge clk);
  if (which < 0) after = rise ? seen_err_rise : seen_err_fall;
  else after = rise ? seen_cam_rise[which] : seen_cam_fall[which];
  delay = (after == earlier) ? 0 : int'(after - seen_write_access);
endtask

task automatic meet_expect_delay(logic [15:0] addr, logic [31:0] data, int which, bit rise,
                                 int want, string what);
  int delay;
  meet_pin_delay(addr, data, which, rise, delay);
  if (delay == 0) fail($sformatf("%s: the pin did not %s", what, rise ? "rise" : "fall"));
  else if (delay != want)
    fail($sformatf(
         "%s: the pin %s %0d cycles after the write's first access cycle, expected %0d",
         what,
         rise ? "rose" : "fell",
         delay,
         want
         ));
  else $display("[%0d] %s: pin %s after %0d cycles", cycle, what, rise ? "rose" : "fell", delay);
endtask

// Every register at its reset value, except CTRL, which the test wrote in
// the first cycle after reset
task automatic meet_reset_values(string what, logic [31:0] ctrl);
  expect_reg(REG_ID, '1, 32'h5553_0101, {what, ": ID"});
  expect_reg(REG_CTRL, '1, ctrl, {what, ": CTRL"});
  expect_reg(REG_STATUS, '1, 0, {what, ": STATUS"});
  expect_reg(REG_ERR_IRQ, '1, 0, {what, ": ERR_IRQ"});
  expect_reg(REG_ERR_IRQ_EN, '1, 0, {what, ": ERR_IRQ_EN"});
  expect_reg(REG_ERRLOG_COUNT, '1, 0, {what, ": ERRLOG_COUNT"});
  expect_reg(REG_ERRLOG_HEAD0, '1, 0, {what, ": ERRLOG_HEAD0"});
  expect_reg(REG_ERRLOG_HEAD1, '1, 0, {what, ": ERRLOG_HEAD1"});
  expect_reg(REG_ECC_CORR, '1, 0, {what, ": ECC_CORR"});
  expect_reg(REG_ECC_UNCORR, '1, 0, {what, ": ECC_UNCORR"});
  expect_reg(REG_INJECT, '1, 0, {what, ": INJECT"});
  expect_reg(REG_INJECT_BITS, '1, 0, {what, ": INJECT_BITS"});
  expect_reg(REG_LUT_ADDR, '1, 0, {what, ": LUT_ADDR"});
  for (int c = 0; c < CAMERAS; c++) begin
    string cam;
    cam = $sformatf("%s: camera %0d", what, c);
    expect_reg(cam_reg(c, CAM_CTRL), '1, 0, {cam, " CAM_CTRL"});
    expect_reg(cam_reg(c, CAM_SELECT), '1, 0, {cam, " CAM_SELECT"});
    expect_reg(cam_reg(c, RING_BASE_LO), '1, 0, {cam, " RING_BASE_LO"});
    expect_reg(cam_reg(c, RING_BASE_HI), '1, 0, {cam, " RING_BASE_HI"});
    expect_reg(cam_reg(c, RING_SIZE), '1, 0, {cam, " RING_SIZE"});
    expect_reg(cam_reg(c, RING_HEAD), '1, 0, {cam, " RING_HEAD"});
    expect_reg(cam_reg(c, RING_TAIL), '1, 0, {cam, " RING_TAIL"});
    expect_reg(cam_reg(c, CAM_STATUS), '1, 0, {cam, " CAM_STATUS"});
    expect_reg(cam_reg(c, CAM_IRQ), '1, 0, {cam, " CAM_IRQ"});
    expect_reg(cam_reg(c, CAM_IRQ_EN), '1, 0, {cam, " CAM_IRQ_EN"});
    expect_reg(cam_reg(c, CAM_FRAMES), '1, 0, {cam, " CAM_FRAMES"});
    expect_reg(cam_reg(c, CAM_DROPS), '1, 0, {cam, " CAM_DROPS"});
    expect_reg(cam_reg(c, CAM_TRUNCS), '1, 0, {cam, " CAM_TRUNCS"});
    expect_reg(cam_reg(c, CAM_SEQ), '1, 0, {cam, " CAM_SEQ"});
    if (LIMG_BUILT) begin
      expect_reg(cam_reg(c, LIMG_BASE_LO), '1, 0, {cam, " LIMG_BASE_LO"});
      expect_reg(cam_reg(c, LIMG_BASE_HI), '1, 0, {cam, " LIMG_BASE_HI"});
      expect_reg(cam_reg(c, LIMG_STRIDE), '1, 0, {cam, " LIMG_STRIDE"});
      expect_reg(cam_reg(c, REMAP_BASE_LO), '1, 0, {cam, " REMAP_BASE_LO"});
      expect_reg(cam_reg(c, REMAP_BASE_HI), '1, 0, {cam, " REMAP_BASE_HI"});
    end
    if (RELABEL_BUILT) begin
      expect_reg(cam_reg(c, FINAL_BASE_LO), '1, 0, {cam, " FINAL_BASE_LO"});
      expect_reg(cam_reg(c, FINAL_BASE_HI), '1, 0, {cam, " FINAL_BASE_HI"});
      expect_reg(cam_reg(c, FINAL_STRIDE), '1, 0, {cam, " FINAL_STRIDE"});
      expect_reg(cam_reg(c, RELABEL_STATUS), '1, 0, {cam, " RELABEL_STATUS"});
      expect_reg(cam_reg(c, RELABEL_DROPS), '1, 0, {cam, " RELABEL_DROPS"});
    end
  end
  if (irq_cam !== 4'b0 || irq_err !== 1'b0)
    fail($sformatf("%s: irq_cam %b irq_err %b with every enable clear", what, irq_cam, irq_err));
endtask

// ===========================================================================
// Reset alone and in mid-traffic
// ===========================================================================
// Before the reset every register that can be moved is moved away from its
// reset value: counters, interrupt causes and enables, a halted ring, a full
// error log with lost entries, ECC counts, LUT_ADDR and an armed injection.
// In case alone the block is idle when rst_n falls. In case traffic four
// cameras stream under backpressure, and in a build with the relabel engine
// its reads are refused so that jobs wait in the queue. In the first cycle
// after reset cameras 0 to 2 each offer a start of frame and the APB host
// offers a CTRL write, and every beat and the write must be taken then.
int meet_active = 0;

// Two slow frames that may be dropped, handed to a camera
task automatic meet_traffic(int c);
  for (int k = 0; k < 2; k++) begin
    usk_ref_ctx  ctx;
    usk_tb_frame job;
    ctx = make_ctx($urandom_range(32, 16), $urandom_range(8, 4));
    if (selected[c] == 6 + k) wait_committed(c);
    program_set(c, 6 + k, ctx);
    select_set(c, 6 + k);
    job = new_frame(c, 6 + k);
    job.fill_blobs(1 + job.width * job.height / 40);
    job.hblank_min   = 40;
    job.hblank_max   = 60;
    job.vblank       = $urandom_range(40, 0);
    job.may_drop     = 1;
    job.ecc_tolerant = 1;
    job.name         = $sformatf("traffic camera %0d frame %0d", c, k);
    send(job);
  end
  meet_active--;
endtask

task automatic meet_load(string what);
  usk_ref_ctx             ctx;
  usk_tb_frame            job;
  logic            [31:0] head;
  logic            [31:0] data;
  longint unsigned        slot;
  bit                     applied;
  int                     ecc;

  // Camera 0: a truncated frame, published
  program_set(0, 2, make_ctx(24, 6));
  select_set(0, 2);
  job = new_frame(0, 2);
  job.fill_blobs(4);
  job.fault       = FAULT_SHORT;
  job.fault_row   = 3;
  job.fault_beats = 2;
  job.name        = {what, ": truncated"};
  send(job);

  // Camera 1: a frame dropped for a full ring
  reader_pause[1] = 1;
  while (reader_busy[1]) @(posedge clk);
  program_ring(1, {8'h31, 32'h0}, HIST_RECORDS + 4);
  program_set(1, 3, make_ctx(32, 4));
  select_set(1, 3);
  job = new_frame(1, 3);
  put_dots(job, 6);
  job.may_drop  = 1;
  job.must_drop = 1;
  job.name      = {what, ": into a full ring"};
  send(job);

  // Camera 2: halted by SLVERR on its next record
  program_set(2, 4, make_ctx(32, 4));
  select_set(2, 4);
  apb.rd(cam_reg(2, RING_HEAD), head);
  slot = ring_base[2] + 64 * longint'(head[23:0]);
  mem.add_error_range(slot, slot + 63, 2'b10, 1);
  job = new_frame(2, 4);
  put_dots(job, 3);
  job.may_drop  = 1;
  job.must_drop = 1;
  job.name      = {what, ": halted"};
  send(job);

  // Camera 3: a published frame, relabeled where the engine is built
  program_set(3, 5, make_ctx(40, 6));
  select_set(3, 5);
  job = new_frame(3, 5);
  job.fill_blobs(5);
  job.name = {what, ": published"};
  send(job);
  wait_done(100_000, what);
  poll_reg(cam_reg(1, CAM_DROPS), '1, 1, 50_000, {what, ": drop"});
  poll_reg(cam_reg(2, CAM_STATUS), 32'h1, 32'h1, 50_000, {what, ": halt"});
  if (RELABEL_BUILT && $test$plusargs("relabel=")) relabel_drain(200_000, what);

  // ECC counts from one single-bit and one double-bit injection into the
  // table, left out with +meet_ecc=0 to keep the larger builds short
  ecc = 1;
  void'($value$plusargs("meet_ecc=%d", ecc));
  ctx             = make_ctx(INJECT_WIDTH, INJECT_HEIGHT);
  ctx.label_image = 0;
  ctx.relabel     = 0;
  program_set(3, 1, ctx);
  select_set(3, 1);
  for (int double_bit = 0; double_bit < 2 && ecc != 0; double_bit++) begin
    apb.wr(REG_INJECT_BITS, {6'b0, 10'd11, 6'b0, 10'd4});
    apb.wr(REG_INJECT, {27'b0, 1'(double_bit), 3'(MEM_TABLE_FIRST), 1'b1});
    applied = 0;
    for (int tries = 0; tries < 3 && !applied; tries++) begin
      send_inject_frame(3, tries[0], MEM_TABLE_FIRST, 1'(double_bit), {what, ": injection"}, job);
      wait_done(50_000, what);
      apb.rd(REG_INJECT, data);
      applied = !data[0];
    end
    if (!applied) fail($sformatf("%s: injection %0d never applied", what, double_bit));
  end

  // Stray responses until the log is full and entries are lost
  while (!mem.quiet()) @(posedge clk);
  for (int k = 0; k < 20; k++) begin
    mem.send_stray(STRAY_ID);
    repeat (3) @(posedge clk);
  end
  repeat (50) @(posedge clk);

  // Registers away from their reset values
  apb.wr(REG_LUT_ADDR, 32'h1ABC);
  for (int c = 0; c < CAMERAS; c++) apb.wr(cam_reg(c, CAM_IRQ_EN), '1);
  apb.wr(REG_ERR_IRQ_EN, 3);

  // The load is there
  apb.rd(REG_ERRLOG_COUNT, data);
  if (data[7:0] != 16 || data[31:16] == 0)
    fail($sformatf("%s: ERRLOG_COUNT %h, the log is not full with entries lost", what, data));
  if (ecc != 0) begin
    apb.rd(REG_ECC_CORR, data);
    if (data == 0) fail({what, ": ECC_CORR 0 before reset, test too weak"});
    apb.rd(REG_ECC_UNCORR, data);
    if (data == 0) fail({what, ": ECC_UNCORR 0 before reset, test too weak"});
  end
  apb.rd(cam_reg(0, CAM_TRUNCS), data);
  if (data == 0) fail({what, ": CAM_TRUNCS 0 before reset, test too weak"});
  if (RELABEL_BUILT && $test$plusargs("relabel=")) begin
    apb.rd(cam_reg(3, RELABEL_STATUS), data);
    if (data == 0) fail({what, ": RELABEL_STATUS 0 before reset, test too weak"});
  end
  repeat (4) @(posedge clk);
  if (irq_cam !== 4'hF || irq_err !== 1'b1)
    fail($sformatf("%s: irq_cam %b irq_err %b before reset", what, irq_cam, irq_err));
endtask

// Armed at the reset. In case alone no frame reads the table before it.
task automatic meet_arm(string what);
  logic [31:0] data;
  apb.wr(REG_INJECT_BITS, {6'b0, 10'd9, 6'b0, 10'd2});
  apb.wr(REG_INJECT, {27'b0, 1'b1, 3'(MEM_TABLE_FIRST), 1'b1});
  apb.rd(REG_INJECT, data);
  $display("[%0d] %s: INJECT %h at reset", cycle, what, data);
endtask

task automatic meet_reset_case(string reset_case);
  usk_ref_ctx             ctx;
  usk_tb_frame            first    [3];
  usk_tb_frame            job;
  int                     held;
  int                     none     [$];
  bit                     err;
  longint unsigned        released;
  longint unsigned        access;
  longint unsigned        start;
  logic            [31:0] data;
  string                  what;

  what = {"reset ", reset_case};
  held = 3;
  void'($value$plusargs("meet_hold=%d", held));
  meet_load(what);

  if (reset_case == "traffic") begin
    set_backpressure(60, 60, 60, 2, 30);
    if (RELABEL_BUILT) mem.ar_ready_percent = 0;
    meet_active = CAMERAS;
    for (int c = 0; c < CAMERAS; c++) begin
      automatic int cc = c;
      fork
        meet_traffic(cc);
      join_none
    end
    while (meet_active > 0) @(posedge clk);
    meet_arm(what);
    pause_readers(1);
    if (RELABEL_BUILT) relabel_stop();

    // Into a frame on the wire with writes waiting for their response
    repeat ($urandom_range(1500, 200)) @(posedge clk);
    start = cycle;
    while (!(|s_axis_tvalid && mem.pending.size() > 0)) begin
      @(posedge clk);
      if (cycle - start > 20_000) begin
        fail({what, ": no frame on the wire with writes open, test too weak"});
        break;
      end
    end
    $display("[%0d] %s: reset with tvalid %b tready %b, %0d responses and %0d reads pending",
             cycle, what, s_axis_tvalid, s_axis_tready, mem.pending.size(), mem.read_queue.size());
  end else begin
    for (int c = 0; c < CAMERAS; c++) while (!cam_idle(c)) @(posedge clk);
    while (!mem.quiet()) @(posedge clk);
    poll_reg(REG_STATUS, 32'h7F, 0, 50_000, {what, ": idle before reset"});
    meet_arm(what);
  end

  // Reset
  pause_readers(1);
  if (RELABEL_BUILT) relabel_stop();
  rst_n <= 1'b0;
  cams_flush();
  repeat (held) @(posedge clk);
  clear_state();
  for (int c = 0; c < CAMERAS; c++) relabel_jobs[c].delete();
  rst_n <= 1'b1;
  released = cycle;

  // First cycle after the edge that samples rst_n high
  ctx      = make_ctx(16, 2);
  for (int c = 0; c < 3; c++) begin
    first[c] = new(c, 0, ctx);
    first[c].fill_random(30);
    first[c].commits    = 0;
    first[c].hblank_min = 32;
    first[c].name       = $sformatf("%s: camera %0d first cycle", what, c);
  end
  @(posedge clk);

  // Outputs of the last cycle in reset, which the edge just sampled
  if (s_axis_tready !== 4'b0 || pready !== 1'b0 || m_axi_awvalid !== 1'b0 ||
      m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0 || irq_cam !== 4'b0 || irq_err !== 1'b0)
    fail($sformatf(
         "%s: in the last reset cycle tready %b pready %b awvalid %b wvalid %b arvalid %b irq %b %b",
         what,
         s_axis_tready,
         pready,
         m_axi_awvalid,
         m_axi_wvalid,
         m_axi_arvalid,
         irq_cam,
         irq_err
         ));
  fork
    begin
      apb.write(REG_CTRL, 32'h1, err);
      access = seen_write_access;
    end
    meet_drive(first[0], none, 0);
    meet_drive(first[1], none, 0);
    meet_drive(first[2], none, 0);
  join
  if (err) fail({what, ": CTRL write in the first cycle after reset answered PSLVERR"});
  if (access != released + 3)
    fail($sformatf(
         "%s: the CTRL write took its access phase at %0d, expected %0d", what, access, released + 3
         ));
  for (int c = 0; c < 3; c++)
    if (first[c].beat_time[0] != released + 2)
      fail($sformatf(
           "%s: camera %0d beat offered in the first cycle taken at %0d, expected %0d",
           what,
           c,
           first[c].beat_time[0],
           released + 2
           ));
  repeat (150) @(posedge clk);

  // Reset values, with nothing committed from the frames of the first cycle
  meet_reset_values(what, 32'h1);
  if (reset_case == "traffic" && RELABEL_BUILT) begin
    mem.ar_ready_percent = 100;
    repeat (300) @(posedge clk);
    if (mem.read_bursts != 0 || !mem.quiet())
      fail($sformatf(
           "%s: %0d read bursts after reset, a relabel job survived", what, mem.read_bursts));
  end
  set_backpressure(100, 100, 100, 2, 12);

  // Normal frames on every camera, the halted and the full ring included.
  // Camera 3 starts with beats without a start of frame, which carry
  // sequence number 0.
  program_defaults();
  pause_readers(0);
  if ($test$plusargs("relabel=")) relabel_start();
  job = new_frame(3, 0);
  job.fill_blobs(3);
  job.fault  = FAULT_NO_SOF;
  job.height = 2;
  job.name   = {what, ": beats without a start of frame"};
  send(job);
  for (int c = 0; c < CAMERAS; c++) send_random(c, 1, $urandom_range(32, 8), $urandom_range(4, 2));
  wait_done(100_000, {what, ": frames after reset"});
  check_error_log({what, ": after reset"});

  // No injection came through the reset
  expect_reg(REG_INJECT, '1, 0, {what, ": INJECT after the frames"});
  expect_reg(REG_ECC_CORR, '1, 0, {what, ": ECC_CORR after the frames"});
  expect_reg(REG_ECC_UNCORR, '1, 0, {what, ": ECC_UNCORR after the frames"});
  for (int c = 0; c < CAMERAS; c++) begin
    expect_reg(cam_reg(c, CAM_FRAMES), '1, next_seq[c], $sformatf(
               "%s: camera %0d CAM_FRAMES", what, c));
    expect_reg(cam_reg(c, CAM_DROPS), '1, 0, $sformatf("%s: camera %0d CAM_DROPS", what, c));
    expect_reg(cam_reg(c, CAM_TRUNCS), '1, 0, $sformatf("%s: camera %0d CAM_TRUNCS", what, c));
    expect_reg(cam_reg(c, CAM_STATUS), '1, 0, $sformatf("%s: camera %0d CAM_STATUS", what, c));
  end
endtask

task automatic test_meet_reset();
  string reset_case;
  reset_case = "alone";
  void'($value$plusargs("meet_case=%s", reset_case));
  if (reset_case != "alone" && reset_case != "traffic") begin
    fail($sformatf("meet_reset: no case %s", reset_case));
    return;
  end
  meet_reset_case(reset_case);
endtask

// ===========================================================================
// Interrupt pins
// ===========================================================================
// The pins against the write that moves them, in cycles from the write's
// first access cycle: 1 means the edge that ends that cycle. irq_cam follows
// CAM_IRQ_EN at once and irq_err follows ERR_IRQ_EN a cycle later. Both fall
// at the edge of a W1C write that clears their cause. A truncated frame
// dropped for a full ring then counts in CAM_TRUNCS and CAM_DROPS without
// CAM_IRQ.TRUNC, and a truncated frame that is published sets it.
task automatic test_meet_irq();
  usk_tb_frame            job;
  logic            [31:0] data;
  logic            [31:0] truncs;
  logic            [31:0] drops;
  longint unsigned        rises;

  // CAM_IRQ.FRAME of camera 1 set with its enable clear
  program_set(1, 1, make_ctx(16, 4));
  select_set(1, 1);
  job = dot_frame(1, 1, "irq frame");
  send(job);
  wait_done(50_000, "irq frame");
  pause_readers(1);
  expect_reg(cam_reg(1, CAM_IRQ), 32'h1, 32'h1, "CAM_IRQ.FRAME");
  if (irq_cam[1] !== 1'b0) fail("irq_cam[1] high with CAM_IRQ_EN clear");
  meet_expect_delay(cam_reg(1, CAM_IRQ_EN), 32'h1, 1, 1, 1, "CAM_IRQ_EN set");
  meet_expect_delay(cam_reg(1, CAM_IRQ_EN), 32'h0, 1, 0, 1, "CAM_IRQ_EN cleared");
  apb.wr(cam_reg(1, CAM_IRQ_EN), 32'h1);
  repeat (4) @(posedge clk);
  meet_expect_delay(cam_reg(1, CAM_IRQ), 32'h1, 1, 0, 1, "CAM_IRQ.FRAME cleared");
  apb.wr(cam_reg(1, CAM_IRQ_EN), 32'h0);

  // ERR_IRQ.ENTRY set by a stray response with its enable clear
  apb.wr(REG_ERR_IRQ_EN, 32'h0);
  apb.wr(REG_ERR_IRQ, 32'h3);
  while (!mem.quiet()) @(posedge clk);
  mem.send_stray(STRAY_ID);
  poll_reg(REG_ERR_IRQ, 32'h1, 32'h1, 2000, "ERR_IRQ.ENTRY");
  if (irq_err !== 1'b0) fail("irq_err high with ERR_IRQ_EN clear");
  meet_expect_delay(REG_ERR_IRQ_EN, 32'h3, -1, 1, 2, "ERR_IRQ_EN set");
  meet_expect_delay(REG_ERR_IRQ_EN, 32'h0, -1, 0, 2, "ERR_IRQ_EN cleared");
  apb.wr(REG_ERR_IRQ_EN, 32'h3);
  repeat (4) @(posedge clk);
  meet_expect_delay(REG_ERR_IRQ, 32'h3, -1, 0, 1, "ERR_IRQ.ENTRY cleared");
  pop_strays(1, "irq stray");
  pause_readers(0);

  // A truncated frame dropped for a full ring, with only TRUNC enabled
  apb.wr(cam_reg(0, CAM_IRQ), 32'h1F);
  apb.wr(cam_reg(0, CAM_IRQ_EN), 32'h8);
  apb.rd(cam_reg(0, CAM_TRUNCS), truncs);
  apb.rd(cam_reg(0, CAM_DROPS), drops);
  reader_pause[0] = 1;
  while (reader_busy[0]) @(posedge clk);
  program_ring(0, {8'h35, 32'h0}, HIST_RECORDS + 2);
  program_set(0, 1, make_ctx(32, 6));
  select_set(0, 1);
  rises = seen_cam_rise[0];
  job   = new_frame(0, 1);
  put_dots(job, 4);
  job.fault       = FAULT_SHORT;
  job.fault_row   = 3;
  job.fault_beats = 2;
  job.may_drop    = 1;
  job.must_drop   = 1;
  job.name        = "truncated into a full ring";
  send(job);
  expect_error(ERR_RING_FULL, 0, job.seq, 0);
  poll_reg(cam_reg(0, CAM_DROPS), '1, drops + 1, 50_000, "truncated frame dropped");
  wait_sent(job, 20_000, "truncated frame dropped");
  repeat (500) @(posedge clk);
  expect_reg(cam_reg(0, CAM_TRUNCS), '1, truncs + 1, "CAM_TRUNCS after a dropped truncated frame");
  expect_reg(cam_reg(0, CAM_IRQ), 32'h1F, 32'h2, "CAM_IRQ after a dropped truncated frame");
  if (seen_cam_rise[0] != rises || irq_cam[0] !== 1'b0)
    fail("irq_cam[0] rose for a truncated frame that was dropped");

  // A truncated frame that is published
  reader_pause[0] = 0;
  program_ring(0, {8'h36, 32'h0}, 256);
  job = new_frame(0, 1);
  put_dots(job, 4);
  job.fault       = FAULT_SHORT;
  job.fault_row   = 3;
  job.fault_beats = 2;
  job.name        = "truncated and published";
  send(job);
  wait_done(50_000, "truncated and published");
  expect_reg(cam_reg(0, CAM_TRUNCS), '1, truncs + 2,
             "CAM_TRUNCS after a published truncated frame");
  expect_reg(cam_reg(0, CAM_IRQ), 32'h8, 32'h8, "CAM_IRQ.TRUNC after a published truncated frame");
  if (irq_cam[0] !== 1'b1) fail("irq_cam[0] low with CAM_IRQ.TRUNC set and enabled");
  apb.wr(cam_reg(0, CAM_IRQ_EN), 32'h0);
  apb.wr(cam_reg(0, CAM_IRQ), 32'h1F);
  check_error_log("irq");
endtask

// ===========================================================================
// Commit against a register write
// ===========================================================================
// Frames of 16 x 2 on camera 0 are driven from the test, so the first beat
// and a register write can be placed any number of cycles apart. The block
// is idle before each trial, so its commit comes at the same distance from
// the first beat every time. A CAM_FRAMES clear placed around it finds the
// cycle that counts the commit, which is the last place where the counter
// reads 1, and the commit is two cycles before it. A write to CAM_SELECT, or
// to SET_THRESH of the selected set, before the commit reaches it, and one
// in the commit's cycle or later does not. The frame-end record tells which
// set or threshold the frame used, and the scoreboard then checks the frame
// against that set.
localparam int MEET_BEAT_DELAY = 12;

function automatic usk_tb_frame meet_commit_frame(int s, usk_ref_ctx ctx, string name);
  usk_tb_frame job;
  job = new(0, s, ctx);
  foreach (job.gray[i]) job.gray[i] = 12'd1500;
  job.gray[1]     = 12'd3000;
  job.gray[6]     = 12'd3000;
  job.gray[16+10] = 12'd3000;
  job.gray[16+14] = 12'd3000;
  job.hblank_min  = 32;
  job.hblank_max  = 32;
  job.vblank      = 0;
  job.name        = name;
  return job;
endfunction

// Kind 0 clears CAM_FRAMES, 1 selects set 2, 2 writes set 1's thresholds.
// The result is CAM_FRAMES afterwards, or 1 when the frame took the new
// value and 0 when it took the old one.
task automatic meet_commit_trial(int kind, int aim, usk_ref_ctx ctx_old, usk_ref_ctx ctx_new,
                                 output int result);
  int                      write_delay;
  int                      offset;
  bit                      err;
  bit                      took_new;
  logic            [ 15:0] addr;
  logic            [ 31:0] data;
  logic            [ 31:0] head;
  logic            [ 31:0] now;
  longint unsigned         access;
  longint unsigned         start;
  bit              [511:0] slot;
  usk_ref_end_t            e;
  usk_tb_frame             job;
  usk_tb_frame             model;
  int                      none        [$];
  string                   what;

  what = $sformatf("commit kind %0d offset %0d", kind, aim);
  case (kind)
    0: begin
      addr = cam_reg(0, CAM_FRAMES);
      data = 0;
    end
    1: begin
      addr = cam_reg(0, CAM_SELECT);
      data = 2;
    end
    default: begin
      addr = set_reg(0, 1, SET_THRESH);
      data = {4'b0, 12'(ctx_new.thr_hi), 4'b0, 12'(ctx_new.thr_lo)};
    end
  endcase
  write_delay = aim + MEET_BEAT_DELAY - 1;
  if (write_delay < 0) begin
    fail({what, ": offset out of reach"});
    return;
  end
  job = meet_commit_frame(1, ctx_old, what);
  if (kind == 0) meet_expect(job);
  pause_readers(1);
  apb.rd(cam_reg(0, RING_HEAD), head);

  // First beat taken at the edge MEET_BEAT_DELAY + 1 from here, the write's
  // first access cycle ending at the edge write_delay + 2
  @(posedge clk);
  fork
    begin
      repeat (MEET_BEAT_DELAY) @(posedge clk);
      meet_drive(job, none, 0);
    end
    begin
      repeat (write_delay) @(posedge clk);
      apb.write(addr, data, err);
      access = seen_write_access;
    end
  join
  if (err) fail({what, ": write answered PSLVERR"});
  offset = int'(access) - int'(job.beat_time[0]);
  if (offset != aim)
    fail($sformatf(
         "%s: write landed %0d cycles from the first beat, aimed at %0d", what, offset, aim));

  if (kind == 0) begin
    pause_readers(0);
    wait_done(20_000, what);
    apb.rd(cam_reg(0, CAM_FRAMES), data);
    result = int'(data);
    return;
  end

  // The frame-end record names the set and counts the pixels it classified
  start = cycle;
  forever begin
    apb.rd(cam_reg(0, RING_HEAD), now);
    if (now[23:0] != head[23:0]) break;
    if (cycle - start > 20_000) begin
      fail({what, ": frame never published"});
      pause_readers(0);
      return;
    end
    repeat (20) @(posedge clk);
  end
  slot = mem.peek_slot(ring_base[0] + 64 * ((now[23:0] + ring_size[0] - 1) % ring_size[0]));
  e    = unpack_end(slot);
  if (kind == 1) took_new = (e.set == 2);
  else took_new = (e.fg_pixels == 0);
  result = took_new;
  if (kind == 1) model = meet_commit_frame(took_new ? 2 : 1, took_new ? ctx_new : ctx_old, what);
  else model = meet_commit_frame(1, took_new ? ctx_new : ctx_old, what);
  meet_expect(model);
  pause_readers(0);
  wait_done(20_000, what);

  // Back to the old value
  if (kind == 1) apb.wr(cam_reg(0, CAM_SELECT), 1);
  else apb.wr(set_reg(0, 1, SET_THRESH), {4'b0, 12'(ctx_old.thr_hi), 4'b0, 12'(ctx_old.thr_lo)});
endtask

task automatic test_meet_commit();
  usk_ref_ctx ctx_old;
  usk_ref_ctx ctx_new;
  int         counted  [int];
  int         count_at;
  int         commit;
  int         result;
  int         first;
  int         last;
  string      line;

  ctx_old             = make_ctx(16, 2);
  ctx_old.label_image = 0;
  ctx_old.relabel     = 0;
  ctx_new             = ctx_old.copy();
  ctx_new.thr_lo      = 0;
  ctx_new.thr_hi      = 1000;
  program_set(0, 1, ctx_old);
  program_set(0, 2, ctx_new);
  select_set(0, 1);
  first    = -4;
  last     = 24;

  // The cycle that counts the commit
  count_at = first - 1;
  line     = "";
  for (int aim = first; aim <= last; aim++) begin
    meet_commit_trial(0, aim, ctx_old, ctx_new, result);
    counted[aim] = result;
    line         = {line, $sformatf(" %0d:%0d", aim, result)};
    if (result == 1) count_at = aim;
  end
  $display("[%0d] commit: CAM_FRAMES after a clear at each offset from the first beat:%s", cycle,
           line);
  if (count_at < first || count_at >= last) begin
    fail($sformatf(
         "commit: no clear between offsets %0d and %0d met the count, test too weak", first, last));
    return;
  end
  for (int aim = first; aim <= last; aim++)
    if (counted[aim] != (aim <= count_at ? 1 : 0))
      fail($sformatf(
           "commit: CAM_FRAMES reads %0d after a clear at offset %0d, the count is at offset %0d",
           counted[aim],
           aim,
           count_at
           ));
  commit = count_at - 2;
  $display("[%0d] commit: counted at offset %0d, so the commit is at offset %0d", cycle, count_at,
           commit);

  // CAM_SELECT, then the selected set, written around the commit
  for (int kind = 1; kind <= 2; kind++) begin
    line = "";
    for (int aim = commit - 3; aim <= commit + 2; aim++) begin
      meet_commit_trial(kind, aim, ctx_old, ctx_new, result);
      line = {line, $sformatf(" %0d:%s", aim - commit, result ? "new" : "old")};
      if (result != (aim < commit ? 1 : 0))
        fail($sformatf(
             "commit: %s written %0d cycles from the commit, the frame took the %s value, expected the %s one",
             kind == 1 ? "CAM_SELECT" : "SET_THRESH of the selected set",
             aim - commit,
             result ? "new" : "old",
             aim < commit ? "new" : "old"
             ));
    end
    $display("[%0d] commit: %s by offset from the commit:%s", cycle,
             kind == 1 ? "CAM_SELECT" : "SET_THRESH", line);
  end
  check_error_log("commit");
endtask

// ===========================================================================
// Restart against a bus error
// ===========================================================================
// Camera 2 sends a frame of one record, which gets SLVERR, with the write
// responses held. Releasing them puts the error response on a known cycle,
// found in a first trial, and CAM_CTRL.RESTART is then written to take effect
// one cycle before, in and one and four cycles after it. A restart before or
// in the cycle of the error leaves the ring halted, with no frame dropped at
// the restart. Four cycles after the error the restart clears the halt. A
// frame is published after each trial.
task automatic test_meet_restart();
  int                     offsets        [$] = '{99, -1, 0, 1, 4};
  int                     response_delay;
  int                     delta;
  int                     measured;
  int                     drop_entries;
  logic            [31:0] head;
  logic            [31:0] status;
  logic            [31:0] drops;
  logic            [31:0] drops_after;
  longint unsigned        slot;
  usk_tb_frame            job;

  program_set(2, 1, make_ctx(32, 4));
  select_set(2, 1);
  response_delay = 0;
  foreach (rel_log_seen[c, k]) rel_log_seen[c][k] = 0;
  foreach (offsets[t]) begin
    int    offset;
    bit    calibrate;
    string what;
    offset    = offsets[t];
    calibrate = (offset == 99);
    what      = calibrate ? "restart calibration" : $sformatf("restart at offset %0d", offset);
    apb.rd(cam_reg(2, CAM_DROPS), drops);
    apb.rd(cam_reg(2, RING_HEAD), head);
    slot = ring_base[2] + 64 * longint'(head[23:0]);
    mem.add_error_range(slot, slot + 63, 2'b10, 1);

    // One record and the frame end, their responses held
    set_backpressure(100, 100, 0, 4, 4);
    job = new_frame(2, 1);
    job.fill_random(0);
    job.put(5, 1, 1);
    job.may_drop  = 1;
    job.must_drop = 1;
    job.name      = what;
    send(job);
    expect_error(ERR_SLVERR, 2, job.seq, 0);
    wait_sent(job, 20_000, what);
    wait_bus_quiet(300);
    if (mem.outstanding != 2 + HIST_RECORDS)
      fail($sformatf("%s: %0d writes held, expected %0d", what, mem.outstanding, 2 + HIST_RECORDS));
    pause_readers(1);

    @(posedge clk);
    if (calibrate) begin
      longint unsigned call;
      call = cycle;
      @(negedge clk);
      mem.b_valid_percent = 100;
      repeat (20) @(posedge clk);
      response_delay = int'(meet_error_response - call);
      $display("[%0d] restart: error response %0d cycles after the release", cycle, response_delay);
    end else begin
      // Release at the falling edge, write from the rising edge, as in test_w1c
      delta = response_delay - 2 + offset;
      fork
        begin
          repeat (delta < 0 ? -delta : 0) @(posedge clk);
          @(negedge clk);
          mem.b_valid_percent = 100;
        end
        begin
          bit err;
          repeat (delta > 0 ? delta : 0) @(posedge clk);
          apb.write(cam_reg(2, CAM_CTRL), 32'h3, err);
          if (err) fail({what, ": RESTART answered PSLVERR"});
        end
      join
      repeat (20) @(posedge clk);
      measured = int'(seen_write_access) - int'(meet_error_response);
      if (measured != offset)
        fail($sformatf("%s: RESTART landed %0d cycles from the error response", what, measured));
    end
    repeat (200) @(posedge clk);
    apb.rd(cam_reg(2, CAM_STATUS), status);
    $display("[%0d] %s: HALTED reads %0d", cycle, what, status[0]);
    if ((calibrate || offset <= 0) && !status[0])
      fail($sformatf("%s: the ring is not halted", what));
    if (!calibrate && offset >= 4 && status[0])
      fail($sformatf("%s: the ring is still halted after the restart", what));

    // A restart that came first, or none yet, drops nothing at the restart
    // that ends the halt, because the frame has released its slot by then
    if (status[0]) begin
      apb.wr(cam_reg(2, CAM_CTRL), 32'h3);
      expect_reg(cam_reg(2, CAM_STATUS), 32'h1, 0, {what, ": HALTED after a second restart"});
      expect_reg(cam_reg(2, CAM_DROPS), '1, drops, {what, ": CAM_DROPS"});
    end else rel_optional_error(ERR_RESTART_DROP, 2, job.seq);
    pause_readers(0);
    set_backpressure(100, 100, 100, 2, 12);

    // Published after the restart
    job = dot_frame(2, 1, {what, ", next frame"});
    send(job);
    wait_done(50_000, what);
    drop_entries = rel_log_seen[2][ERR_RESTART_DROP];
    rel_check_log(what);
    drop_entries = rel_log_seen[2][ERR_RESTART_DROP] - drop_entries;
    apb.rd(cam_reg(2, CAM_DROPS), drops_after);
    if (drops_after - drops != drop_entries)
      fail($sformatf(
           "%s: CAM_DROPS up by %0d with %0d RESTART_DROP entries",
           what,
           drops_after - drops,
           drop_entries
           ));
  end
endtask

// ===========================================================================
// RING_TAIL written while a frame is being written
// ===========================================================================
// Camera 1's reader stops with one frame of ten records unread in a ring of
// 24 slots. The next frame needs 22 slots, more than the old tail leaves, and
// its records end on 21 separate rows. Once its first record is in memory
// the reader takes the first frame and writes RING_TAIL, which leaves room
// for the whole frame. The frame must be published and nothing dropped.
task automatic test_meet_tail();
  int                     size;
  int                     first_slots;
  int                     written;
  logic            [31:0] drops;
  longint unsigned        addr;
  longint unsigned        start;
  usk_ref_ctx             ctx;
  usk_tb_frame            job;
  usk_tb_frame            next;

  size = 24 + 2 * HIST_RECORDS;
  program_ring(1, {8'h34, 32'h0}, size);
  apb.rd(cam_reg(1, CAM_DROPS), drops);
  reader_pause[1] = 1;
  while (reader_busy[1]) @(posedge clk);

  // Ten records left unread
  program_set(1, 1, make_ctx(32, 6));
  select_set(1, 1);
  job = new_frame(1, 1);
  put_dots(job, 10);
  job.name = "tail, unread frame";
  send(job);
  first_slots = 10 + HIST_RECORDS + 1;
  poll_reg(cam_reg(1, RING_HEAD), '1, first_slots, 50_000, "tail, unread frame");
  mem.unread_to[1] = first_slots;

  // One dot every other row, slow rows
  ctx              = make_ctx(16, 43);
  ctx.label_image  = 0;
  ctx.relabel      = 0;
  program_set(1, 2, ctx);
  select_set(1, 2);
  next = new_frame(1, 2);
  next.fill_random(0);
  for (int k = 0; k < 21; k++) next.put(4, 2 * k + 1, 1);
  next.hblank_min = 100;
  next.hblank_max = 100;
  next.name       = "tail, frame in progress";
  send(next);
  if (first_slots + 21 + HIST_RECORDS + 1 <= size - 1)
    fail("tail: the frame fits under the old tail, test too weak");

  // Its first record in memory, then the reader moves the tail
  addr  = ring_base[1] + 64 * first_slots;
  start = cycle;
  while (!(mem.fresh.exists(
      addr
  ) && mem.fresh[addr])) begin
    @(posedge clk);
    if (cycle - start > 100_000) begin
      fail("tail: the frame's first record was never written");
      break;
    end
  end
  // Slots up to the one before the old tail, which the frame may use
  written = 0;
  for (int k = first_slots; k < size - 1; k++) begin
    longint unsigned a;
    a = ring_base[1] + 64 * k;
    if (mem.fresh.exists(a) && mem.fresh[a]) written++;
  end
  if (written >= size - 1 - first_slots || next.sent)
    fail($sformatf("tail: %0d records already written when the tail moved, test too weak", written
         ));
  read_ring(1);
  $display("[%0d] tail: RING_TAIL written with %0d records of the frame in memory", cycle, written);
  reader_pause[1] = 0;

  wait_done(200_000, "tail");
  expect_reg(cam_reg(1, CAM_DROPS), '1, drops, "tail: CAM_DROPS");
  check_error_log("tail");
endtask

// ===========================================================================
// Error log entries of protocol faults
// ===========================================================================
// A frame with long lines on rows 0, 2 and 3 logs LONG_LINE three times, each
// with its row. Three lines after the end of a frame log one EXTRA_LINE, and
// two lines after the next frame log another.
task automatic test_meet_log();
  usk_tb_frame job;
  int          none [$];
  int          longs[$] = '{2, 0, 1, 5, 0, 0};

  program_set(2, 1, make_ctx(24, 6));
  select_set(2, 1);
  wait_committed(2);
  apb.wr(REG_ERR_IRQ, 3);

  job = new_frame(2, 1);
  job.fill_blobs(6);
  job.fault       = FAULT_LONG;
  job.fault_row   = 0;
  job.fault_beats = 2;
  job.name        = "long lines on rows 0, 2 and 3";
  meet_expect(job);
  expect_error(ERR_LONG_LINE, 2, job.seq, 0);
  expect_error(ERR_LONG_LINE, 2, job.seq, 2);
  expect_error(ERR_LONG_LINE, 2, job.seq, 3);
  meet_drive(job, longs, 0);

  job = new_frame(2, 1);
  job.fill_blobs(6);
  job.name = "three lines after the frame";
  meet_expect(job);
  expect_error(ERR_EXTRA_LINE, 2, job.seq, 0);
  meet_drive(job, none, 3);

  job = new_frame(2, 1);
  job.fill_blobs(6);
  job.name = "two lines after the frame";
  meet_expect(job);
  expect_error(ERR_EXTRA_LINE, 2, job.seq, 0);
  meet_drive(job, none, 2);

  job = new_frame(2, 1);
  job.fill_blobs(6);
  job.name = "clean frame";
  meet_expect(job);
  meet_drive(job, none, 0);
  wait_done(50_000, "log");
  check_error_log("log");
endtask

// ===========================================================================
// INJECT_BITS written while an injection is armed
// ===========================================================================
// A double-bit injection into the table is armed with bits 2 and 9, and
// INJECT_BITS is then written with bit 3 twice, which as a double-bit
// injection would flip nothing. The armed bits must strike: one ECC_UNCORR,
// one ECC_DOUBLE entry and no ECC_CORR. A single-bit injection into the merge
// log armed with bit 5 then sees INJECT_BITS written out of range, which must
// neither refuse nor cancel it, and it is counted once in ECC_CORR.
task automatic meet_bits_case(bit double_bit, int memory, logic [31:0] armed_bits,
                              logic [31:0] later_bits, string what);
  usk_tb_frame        job;
  logic        [31:0] data;
  logic        [31:0] arm;
  bit                 applied;
  int                 applied_seq;

  apb.wr(REG_ECC_CORR, 0);
  apb.wr(REG_ECC_UNCORR, 0);
  ecc_corrected_seen   = 0;
  ecc_uncorrected_seen = 0;
  poisoned_seen        = 0;
  arm                  = {27'b0, double_bit, 3'(memory), 1'b1};
  apb.wr(REG_INJECT_BITS, armed_bits);
  apb.wr(REG_INJECT, arm);
  apb.wr(REG_INJECT_BITS, later_bits);
  expect_reg(REG_INJECT_BITS, '1, later_bits & 32'h03FF_03FF, {what, ": INJECT_BITS read back"});
  expect_reg(REG_INJECT, '1, arm, {what, ": INJECT still armed"});

  applied     = 0;
  applied_seq = 0;
  for (int tries = 0; tries < 3 && !applied; tries++) begin
    send_inject_frame(0, tries[0], memory, double_bit, what, job);
    wait_done(50_000, what);
    apb.rd(REG_INJECT, data);
    if (!data[0]) begin
      applied     = 1;
      applied_seq = job.seq;
    end
  end
  if (!applied) fail({what, ": ARM still set after three frames"});

  // A small frame behind, whose frame-end record would count an error that
  // came after the struck frame's own
  select_set(0, 2);
  job = new_frame(0, 2);
  put_dots(job, 3);
  job.ecc_tolerant = 1;
  job.name         = {what, " then clean"};
  send(job);
  wait_done(50_000, what);
  select_set(0, 1);

  expect_reg(REG_INJECT, '1, arm & ~32'h1, {what, ": INJECT after the injection"});
  expect_reg(REG_ECC_CORR, '1, double_bit ? 0 : 1, {what, ": ECC_CORR"});
  expect_reg(REG_ECC_UNCORR, '1, double_bit ? 1 : 0, {what, ": ECC_UNCORR"});
  if (ecc_corrected_seen != (double_bit ? 0 : 1) || ecc_uncorrected_seen != (double_bit ? 1 : 0))
    fail($sformatf(
         "%s: frame-end records count %0d corrected and %0d uncorrected errors",
         what,
         ecc_corrected_seen,
         ecc_uncorrected_seen
         ));
  if (poisoned_seen != 0) fail($sformatf("%s: %0d poisoned records", what, poisoned_seen));
  if (double_bit && applied) expect_error(ERR_ECC_DOUBLE, 0, applied_seq, memory);
  check_error_log(what);
endtask

task automatic test_meet_inject_bits();
  usk_ref_ctx ctx;
  errs_setup();
  ctx             = make_ctx(32, 4);
  ctx.label_image = 0;
  program_set(0, 2, ctx);
  meet_bits_case(1, MEM_TABLE_FIRST, {6'b0, 10'd9, 6'b0, 10'd2}, {6'b0, 10'd3, 6'b0, 10'd3},
                 "inject bits double");
  meet_bits_case(0, MEM_MERGE_LOG, {6'b0, 10'd0, 6'b0, 10'd5}, {6'b0, 10'd1023, 6'b0, 10'd1023},
                 "inject bits single");
  apb.wr(REG_INJECT, 0);
  apb.wr(REG_INJECT_BITS, 0);
endtask

// ===========================================================================
// RELABEL_DROPS cleared in the cycle of a drop
// ===========================================================================
// Reads are refused, so four jobs of camera 0 stay in the queue. Each frame of
// camera 1 then has its job dropped when it is published, which sets
// CAM_IRQ.RELABEL, the only cause enabled on irq_cam[1]. The frames are alike
// and use the same areas, and their write responses are held and released,
// so the drop comes on a known cycle, found in a first trial. RELABEL_DROPS
// is then cleared to take effect one cycle before, in, and one and three
// cycles after the drop. It must read 1 in the first two trials and 0 in the
// last.
task automatic test_meet_drops();
  int                     offsets    [$] = '{99, -1, 0, 1, 3, -1, 0, 1};
  int                     drop_delay;
  int                     delta;
  int                     measured;
  int                     held;
  logic            [31:0] data;
  longint unsigned        stride;
  usk_ref_ctx             ctx;
  usk_tb_frame            job;

  if (!RELABEL_BUILT) begin
    fail("meet_drops needs the relabel engine");
    return;
  end
  relabel_start();
  mem.ar_ready_percent = 0;
  for (int k = 0; k < RELABEL_QUEUE; k++) begin
    ctx = relabel_ctx(32, 4, 1);
    relabel_send(0, 1 + k % 3, ctx, 1, "held", job, 1 << RL_DONE);
    relabel_wait_published(job, 200_000, "drops");
  end
  poll_reg(REG_STATUS, 32'h70, RELABEL_QUEUE << 4, 20_000, "drops: queue full");

  // Alike frames of camera 1 on fixed areas
  stride = 64;
  relabel_fix(1, limg_alloc(1, stride * 4), limg_alloc(1, REMAP_BYTES), limg_alloc(
              1, (stride + 64) * 4), stride);
  ctx = relabel_ctx(24, 4, 1);
  program_set(1, 1, ctx);
  select_set(1, 1);
  apb.wr(cam_reg(1, CAM_IRQ_EN), 32'(1) << IRQ_RELABEL);
  drop_delay = 0;
  held       = 0;
  foreach (offsets[t]) begin
    int           offset;
    bit           calibrate;
    bit           w1c;
    logic  [15:0] addr;
    logic  [31:0] value;
    string        what;
    offset = offsets[t];
    calibrate = (offset == 99);
    w1c = t >= 5;
    addr = w1c ? cam_reg(1, CAM_IRQ) : cam_reg(1, RELABEL_DROPS);
    value = w1c ? 32'(1) << IRQ_RELABEL : 0;
    what = calibrate ? "drops calibration" :
        $sformatf("%s at offset %0d", w1c ? "CAM_IRQ.RELABEL W1C" : "RELABEL_DROPS clear", offset);

    // Its responses held, then the watchers and readers stopped, so that
    // no other access moves the aimed write
    set_backpressure(100, 100, 0, 4, 4);
    job = new_frame(1, 1);
    job.fill_random(0);
    job.put(3, 1, 1);
    job.put(12, 2, 1);
    job.relabel_allowed = 1 << RL_DROPPED;
    job.name            = what;
    send(job);
    wait_sent(job, 20_000, what);
    wait_bus_quiet(400);
    if (calibrate) held = mem.outstanding;
    else if (mem.outstanding != held)
      fail($sformatf("%s: %0d writes held, the calibration had %0d", what, mem.outstanding, held));
    relabel_stop();
    pause_readers(1);
    apb.wr(cam_reg(1, CAM_IRQ), 32'(1) << IRQ_RELABEL);
    apb.wr(cam_reg(1, RELABEL_DROPS), 0);
    repeat (4) @(posedge clk);
    if (irq_cam[1] !== 1'b0) fail({what, ": irq_cam[1] high before the drop"});

    @(posedge clk);
    if (calibrate) begin
      longint unsigned call;
      call = cycle;
      @(negedge clk);
      mem.b_valid_percent = 100;
      wait_irq(1, 2000, what);
      repeat (4) @(posedge clk);
      drop_delay = int'(seen_cam_rise[1] - 1 - call);
      $display("[%0d] drops: drop %0d cycles after the release", cycle, drop_delay);
      apb.rd(cam_reg(1, RELABEL_DROPS), data);
      if (data != 1) fail($sformatf("%s: RELABEL_DROPS reads %0d after one drop", what, data));
    end else begin
      delta = drop_delay - 2 + offset;
      fork
        begin
          repeat (delta < 0 ? -delta : 0) @(posedge clk);
          @(negedge clk);
          mem.b_valid_percent = 100;
        end
        begin
          bit err;
          repeat (delta > 0 ? delta : 0) @(posedge clk);
          apb.write(addr, value, err);
          if (err) fail({what, ": write answered PSLVERR"});
        end
      join
      repeat (20) @(posedge clk);
      measured = int'(seen_write_access) - int'(seen_cam_rise[1] - 1);
      if (measured != offset)
        fail($sformatf("%s: the write landed %0d cycles from the drop", what, measured));
      apb.rd(addr, data);
      if (w1c) begin
        // The bit stays set when the clear comes first or meets the set
        data = data[IRQ_RELABEL];
        $display("[%0d] %s: CAM_IRQ.RELABEL reads %0d, irq_cam[1] %b", cycle, what, data,
                 irq_cam[1]);
        if (data != (offset <= 0 ? 1 : 0) || irq_cam[1] !== data[0])
          fail($sformatf(
               "%s: CAM_IRQ.RELABEL reads %0d with irq_cam[1] %b, expected %0d",
               what,
               data,
               irq_cam[1],
               offset <= 0 ? 1 : 0
               ));
        if (offset == 0 && seen_cam_fall[1] >= seen_write_access)
          fail({what, ": irq_cam[1] fell although the W1C write met the set"});
      end else begin
        $display("[%0d] %s: RELABEL_DROPS reads %0d", cycle, what, data);
        if (offset <= 0 && data != 1)
          fail($sformatf("%s: RELABEL_DROPS reads %0d, expected 1", what, data));
        if (offset >= 3 && data != 0)
          fail($sformatf("%s: RELABEL_DROPS reads %0d, expected 0", what, data));
      end
    end

    // The drop reported with the frame's sequence number
    apb.rd(cam_reg(1, RELABEL_STATUS), data);
    if (data != {13'b0, 3'(RL_DROPPED), 16'(job.seq)})
      fail($sformatf("%s: RELABEL_STATUS %h, expected a drop of seq %0d", what, data, job.seq));
    else relabel_ended(1, job.seq, RL_DROPPED);
    apb.wr(cam_reg(1, CAM_IRQ), 32'(1) << IRQ_RELABEL);
    pause_readers(0);
    relabel_start();
    set_backpressure(100, 100, 100, 2, 12);
    relabel_wait_published(job, 50_000, what);
  end
  apb.wr(cam_reg(1, CAM_IRQ_EN), 0);
  mem.ar_ready_percent = 100;
  relabel_end("drops");
endtask

// ===========================================================================
// A frame published in the cycle a relabel job ends
// ===========================================================================
// Reads are refused while job J0 of camera 0 and three jobs of camera 2 are
// queued, so the queue is full. Frame P of camera 1 then waits with its write
// responses held. J0's first read answers SLVERR, so J0 ends soon after reads
// are let through. In a first trial P is published while reads are still
// refused, so its job must be dropped, and the delays of both events are
// found. The responses of P are then let through so that P is published one
// cycle before, in, or one cycle after the cycle J0 ends. The end is seen on
// irq_cam[0] (CAM_IRQ.RELABEL alone enabled) and the publication on
// irq_cam[1] (CAM_IRQ.FRAME alone). In the cycle J0 ends it frees its place
// first, so P's job must be queued and done, as it must be a cycle later.
// The trial a cycle earlier is printed and not held to an outcome, because
// the cycle that queues a job is not tied to the cycle CAM_IRQ.FRAME is set.
// Each trial is judged by the distance measured on the pins.
function automatic usk_tb_frame meet_publish_frame(int c, string name);
  usk_tb_frame job;
  job = new_frame(c, 1);
  job.fill_random(0);
  job.put(2, 0, 1);
  job.put(9, 1, 1);
  job.put(13, 0, 1);
  job.hblank_min = 32;
  job.hblank_max = 32;
  job.vblank     = 0;
  job.name       = name;
  return job;
endfunction

task automatic test_meet_publish();
  int                 offsets       [$] = '{99, -1, 0, 1};
  int                 end_delay;
  bit                 hit           [int];
  int                 publish_delay;
  int                 delta;
  int                 measured;
  logic        [31:0] data;
  usk_ref_ctx         ctx;
  usk_tb_frame        first;
  usk_tb_frame        job;
  usk_tb_frame        late;

  if (!RELABEL_BUILT) begin
    fail("meet_publish needs the relabel engine");
    return;
  end
  relabel_start();
  mem.read_latency_min = 4;
  mem.read_latency_max = 4;
  ctx                  = relabel_ctx(16, 2, 1);
  program_set(0, 1, ctx);
  select_set(0, 1);
  program_set(1, 1, ctx);
  select_set(1, 1);
  program_set(2, 1, ctx);
  select_set(2, 1);
  apb.wr(cam_reg(0, CAM_IRQ_EN), 32'(1) << IRQ_RELABEL);
  apb.wr(cam_reg(1, CAM_IRQ_EN), 32'h1);
  end_delay     = 0;
  publish_delay = 0;

  foreach (offsets[t]) begin
    int    offset;
    bit    calibrate;
    string what;
    offset = offsets[t];
    calibrate = (offset == 99);
    what = calibrate ? "publish calibration" : $sformatf("publish at offset %0d", offset);

    // J0, whose first read fails, and three jobs behind it
    mem.ar_ready_percent = 0;
    first = meet_publish_frame(0, {what, ", J0"});
    first.relabel_allowed = 1 << RL_READ_ERROR;
    send(first);
    first.relabel_resp = 2;
    relabel_wait_published(first, 50_000, what);
    mem.add_read_error_burst(mem.read_bursts, 2'b10);
    for (int k = 0; k < RELABEL_QUEUE - 1; k++) begin
      job                 = meet_publish_frame(2, {what, ", queued"});
      job.relabel_allowed = 1 << RL_DONE;
      send(job);
    end
    relabel_wait_published(job, 50_000, what);
    poll_reg(REG_STATUS, 32'h70, RELABEL_QUEUE << 4, 20_000, {what, ": queue full"});

    // P with its responses held
    apb.wr(cam_reg(0, CAM_IRQ), 32'h1F);
    apb.wr(cam_reg(1, CAM_IRQ), 32'h1F);
    apb.wr(cam_reg(1, RELABEL_DROPS), 0);
    set_backpressure(100, 100, 0, 4, 4);
    late                 = meet_publish_frame(1, {what, ", P"});
    late.relabel_allowed = calibrate ? 1 << RL_DROPPED : (1 << RL_DROPPED) | (1 << RL_DONE);
    send(late);
    wait_sent(late, 20_000, what);
    wait_bus_quiet(300);
    if (irq_cam[1:0] !== 2'b0) fail({what, ": an interrupt is high before the trial"});

    @(posedge clk);
    if (calibrate) begin
      longint unsigned call;
      call = cycle;
      @(negedge clk);
      mem.b_valid_percent = 100;
      wait_irq(1, 2000, what);
      repeat (4) @(posedge clk);
      publish_delay = int'(seen_cam_rise[1] - 1 - call);
      repeat (50) @(posedge clk);
      call = cycle;
      @(negedge clk);
      mem.ar_ready_percent = 100;
      wait_irq(0, 2000, what);
      repeat (4) @(posedge clk);
      end_delay = int'(seen_cam_rise[0] - 1 - call);
      $display(
          "[%0d] publish: publication %0d cycles after its responses, J0's end %0d after reads",
          cycle, publish_delay, end_delay);
    end else begin
      // Responses let through delta cycles after reads
      delta = end_delay + offset - publish_delay;
      fork
        begin
          repeat (delta < 0 ? -delta : 0) @(posedge clk);
          @(negedge clk);
          mem.ar_ready_percent = 100;
        end
        begin
          repeat (delta > 0 ? delta : 0) @(posedge clk);
          @(negedge clk);
          mem.b_valid_percent = 100;
        end
      join
      wait_irq(0, 2000, what);
      wait_irq(1, 2000, what);
      repeat (4) @(posedge clk);
      measured      = int'(seen_cam_rise[1]) - int'(seen_cam_rise[0]);
      hit[measured] = 1;
      if (measured != offset)
        $display("[%0d] %s: published %0d cycles from J0's end", cycle, what, measured);
    end
    set_backpressure(100, 100, 100, 2, 12);
    relabel_wait_end(late, 50_000, what);
    apb.rd(cam_reg(1, RELABEL_DROPS), data);
    $display("[%0d] %s: P's job %s, RELABEL_DROPS %0d", cycle, what, relabel_outcome_str(
             late.relabel_outcome), data);
    if (data != (late.relabel_outcome == RL_DROPPED ? 1 : 0))
      fail($sformatf(
           "%s: RELABEL_DROPS reads %0d after a job %s",
           what,
           data,
           relabel_outcome_str(
               late.relabel_outcome
           )
           ));
    if (!calibrate && measured >= 0 && late.relabel_outcome != RL_DONE)
      fail($sformatf(
           "%s: published %0d cycles after J0's end, P's job %s, expected done",
           what,
           measured,
           relabel_outcome_str(
               late.relabel_outcome
           )
           ));
    relabel_drain(200_000, what);
  end
  if (!hit.exists(0) || !hit.exists(1))
    fail("publish: no trial published P in the cycle of J0's end and the cycle after");
  apb.wr(cam_reg(0, CAM_IRQ_EN), 0);
  apb.wr(cam_reg(1, CAM_IRQ_EN), 0);
  mem.clear_error_ranges();
  relabel_end("publish");
endtask

// ===========================================================================
// Label exhaustion at the top level
// ===========================================================================
// In a build of 1,024 labels a frame of 8,192 x 3 opens 2,048 one-pixel
// components on row 0 and holds a bar of 21 pixels on row 2. The labels run
// out on row 0,
// so EXHAUSTED is logged once with row 0 as its detail, and the frame-end
// record reports the overflow. The reference model has no label limit, so
// this frame is read from the ring by the test: the areas of its records and
// the unlabeled pixels add up to fg_pixels, every record that ends below row
// 0 is flagged overflowed, and no record is flagged incomplete. The next frame
// of the camera must be exact again.
localparam int MEET_ERR_EXHAUSTED = 8;

task automatic test_meet_exhaust();
  usk_ref_ctx              ctx;
  usk_tb_frame             job;
  logic            [ 31:0] head;
  logic            [ 31:0] start_head;
  bit              [511:0] slot;
  bit                      fresh;
  usk_ref_comp_t           recs       [$];
  usk_ref_end_t            e;
  longint unsigned         areas;
  int                      slots;

  ctx             = make_ctx(8192, 3);
  ctx.label_image = 0;
  ctx.relabel     = 0;
  program_set(1, 1, ctx);
  select_set(1, 1);
  reader_pause[1] = 1;
  while (reader_busy[1]) @(posedge clk);
  apb.rd(cam_reg(1, RING_HEAD), start_head);
  if (start_head[23:0] != reader_tail[1]) fail("exhaust: the ring of camera 1 is not empty");

  job = new_frame(1, 1);
  job.fill_random(0);
  for (int k = 0; k < 2048; k++) job.put(4 * k, 0, 1);
  for (int x = 100; x <= 120; x++) job.put(x, 2, 1);
  job.name = "labels run out on row 0";
  job.seq  = next_seq[1];
  next_seq[1]++;
  expect_error(MEET_ERR_EXHAUSTED, 1, job.seq, 0);
  cam_push(job);
  wait_sent(job, 20_000, "exhaust");

  // Read the frame from the ring
  slots = 0;
  forever begin
    apb.rd(cam_reg(1, RING_HEAD), head);
    if (head[23:0] != start_head[23:0]) break;
    if (++slots > 1000) begin
      fail("exhaust: the frame was never published");
      break;
    end
    repeat (50) @(posedge clk);
  end
  while (reader_tail[1] != head[23:0]) begin
    slot = mem.read_slot(ring_base[1] + 64 * longint'(reader_tail[1]), fresh);
    if (!fresh) fail($sformatf("exhaust: published slot %0d was not written", reader_tail[1]));
    if (slot[1:0] == 2'd1) e = unpack_end(slot);
    else recs.push_back(unpack_comp(slot));
    reader_tail[1] = (reader_tail[1] + 1) % ring_size[1];
  end
  apb.wr(cam_reg(1, RING_TAIL), 32'(reader_tail[1]));
  mem.unread_from[1] = reader_tail[1];
  mem.unread_to[1]   = reader_tail[1];

  areas              = 0;
  foreach (recs[i]) begin
    areas += recs[i].area;
    if (recs[i].y_max > 0 && !recs[i].flags[5])
      fail($sformatf(
           "exhaust: record ending on row %0d without the overflowed flag: %s",
           recs[i].y_max,
           comp_str(
               recs[i]
           )
           ));
    if (recs[i].flags[3]) fail({"exhaust: record flagged incomplete: ", comp_str(recs[i])});
  end
  $display("[%0d] exhaust: %0d records, frame end %s", cycle, recs.size(), end_str(e));
  if (e.flags != 8'd1 || e.seq != job.seq || e.camera != 1 || e.set != 1)
    fail({"exhaust: frame-end record ", end_str(e)});
  if (!e.status[ST_OVERFLOWED] || e.status[ST_TRUNCATED])
    fail($sformatf("exhaust: frame-end status %04h, expected the overflow bit alone", e.status));
  if (e.records != recs.size() || e.filtered != 0 || e.components != recs.size())
    fail($sformatf(
         "exhaust: %0d records read, the frame-end record counts %0d of %0d components",
         recs.size(),
         e.records,
         e.components
         ));
  if (e.fg_pixels != 2069 || areas + e.unlabeled != e.fg_pixels)
    fail($sformatf(
         "exhaust: fg_pixels %0d, areas %0d and unlabeled %0d, expected 2069 in all",
         e.fg_pixels,
         areas,
         e.unlabeled
         ));
  if (e.unlabeled < 2048 - `USK_LABELS)
    fail($sformatf(
         "exhaust: %0d pixels unlabeled, at least %0d expected", e.unlabeled, 2048 - `USK_LABELS));
  if (e.last_row != 2 || e.width != 8192 || e.height != 3)
    fail({"exhaust: frame size or last row in ", end_str(e)});
  reader_pause[1] = 0;

  // Labels come back for the next frame
  ctx             = make_ctx(64, 8);
  program_set(1, 2, ctx);
  select_set(1, 2);
  job = new_frame(1, 2);
  job.fill_blobs(12);
  job.name = "after the exhaustion";
  send(job);
  wait_done(50_000, "exhaust");
  expect_reg(cam_reg(1, CAM_FRAMES), '1, next_seq[1], "exhaust: CAM_FRAMES");
  check_error_log("exhaust");
endtask
