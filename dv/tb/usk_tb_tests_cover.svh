// =============================================================================
// usk_tb_tests_cover.svh : top-level tests for cover points
// =============================================================================

// ===========================================================================
// Port events
// ===========================================================================
// Each event keeps the cycle of its latest occurrence, counted like the
// scoreboard's own cycle, so two of them can be compared exactly
localparam logic [3:0] STRAY_ID = 4'd6;

longint unsigned       seen_write_access = 0;
longint unsigned       seen_response = 0;
longint unsigned       seen_err_rise = 0;
longint unsigned       seen_err_fall = 0;
longint unsigned       seen_cam_rise         [CAMERAS];
longint unsigned       seen_cam_fall         [CAMERAS];
int                    seen_w_beat = 0;
logic                  apb_setup_last = 1'b0;
logic                  irq_err_last = 1'b0;
logic            [3:0] irq_cam_last = '0;

always @(posedge clk) begin
  if (psel && penable && pwrite && apb_setup_last) seen_write_access <= cycle;
  if (m_axi_bvalid && m_axi_bready) seen_response <= cycle;
  if (irq_err && !irq_err_last) seen_err_rise <= cycle;
  if (!irq_err && irq_err_last) seen_err_fall <= cycle;
  for (int c = 0; c < CAMERAS; c++) begin
    if (irq_cam[c] && !irq_cam_last[c]) seen_cam_rise[c] <= cycle;
    if (!irq_cam[c] && irq_cam_last[c]) seen_cam_fall[c] <= cycle;
  end
  if (!rst_n) seen_w_beat <= 0;
  else if (m_axi_wvalid && m_axi_wready) seen_w_beat <= m_axi_wlast ? 0 : seen_w_beat + 1;
  apb_setup_last <= psel && !penable;
  irq_err_last   <= irq_err;
  irq_cam_last   <= irq_cam;
end

// ===========================================================================
// Helpers
// ===========================================================================
// Interrupt pin by number, -1 for irq_err
function automatic logic irq_line(int which);
  return which < 0 ? irq_err : irq_cam[which];
endfunction

task automatic wait_irq(int which, int unsigned limit, string what);
  for (int unsigned n = 0; irq_line(which) !== 1'b1; n++) begin
    if (n >= limit) begin
      fail($sformatf("%s: interrupt still low after %0d cycles", what, limit));
      return;
    end
    @(posedge clk);
  end
endtask

// The bus is quiet once no burst has completed for a while
task automatic wait_bus_quiet(int unsigned cycles);
  int              bursts;
  longint unsigned since;
  bursts = mem.bursts;
  since  = cycle;
  while (cycle - since < cycles) begin
    @(posedge clk);
    if (mem.bursts != bursts) begin
      bursts = mem.bursts;
      since  = cycle;
    end
  end
endtask

// Read and remove the stray-response entries, then clear ERR_IRQ
task automatic pop_strays(int count, string what);
  logic [31:0] data;
  logic [31:0] head0;
  logic [31:0] head1;
  apb.rd(REG_ERRLOG_COUNT, data);
  if (data[7:0] != count)
    fail($sformatf("%s: ERRLOG_COUNT holds %0d entries, expected %0d", what, data[7:0], count));
  for (int k = 0; k < int'(data[7:0]); k++) begin
    apb.rd(REG_ERRLOG_HEAD0, head0);
    apb.rd(REG_ERRLOG_HEAD1, head1);
    if (!head1[31] || head0[4:0] != ERR_STRAY_RESP || head0[9:8] != STRAY_ID[1:0] ||
        head0[31:16] != 0 || head1[15:0] != 16'(STRAY_ID))
      fail($sformatf("%s: error entry %h %h, expected a stray response", what, head0, head1));
    apb.wr(REG_ERRLOG_POP, 0);
  end
  apb.wr(REG_ERR_IRQ, 32'h3);
endtask

// Small frame of isolated dots, the same in every trial so that each one
// writes the same bursts
function automatic usk_tb_frame dot_frame(int c, int s, string name);
  usk_tb_frame job;
  job = new_frame(c, s);
  put_dots(job, 2);
  job.hblank_min = 32;
  job.hblank_max = 32;
  job.vblank     = 20;
  job.name       = name;
  return job;
endfunction

// ===========================================================================
// Reset in the middle of a write burst
// ===========================================================================
// Each round resets the block right after beat 1, 2 or 3 of a burst while
// cameras stream
task automatic test_reset_burst();
  usk_tb_frame            job;
  logic            [31:0] data;
  bit                     err;
  longint unsigned        start;
  longint unsigned        released;

  for (int round = 0; round < 3; round++) begin
    pause_readers(1);
    set_backpressure(100, 40, 70, 2, 30);
    fork
      begin
        for (int c = 0; c < CAMERAS; c++) begin
          automatic int cc = c;
          fork
            for (int k = 0; k < 3; k++)
            send_random(cc, 1 + k, $urandom_range(64, 16), $urandom_range(12, 4));
          join_none
        end
        wait fork;
      end
    join

    // Reset right after a non-last beat of a burst, while a camera streams
    start = cycle;
    forever begin
      @(posedge clk);
      if (m_axi_wvalid && m_axi_wready && !m_axi_wlast && seen_w_beat == round &&
          (|s_axis_tvalid || cycle - start > 20_000))
        break;
      if (cycle - start > 40_000) begin
        fail($sformatf("reset round %0d: no burst reached beat %0d", round, round + 1));
        break;
      end
    end
    if (mem.outstanding == 0) fail($sformatf("reset round %0d: no write open at reset", round));
    $display("[%0d] reset round %0d after beat %0d of a burst, tvalid %b, %0d writes open", cycle,
             round, seen_w_beat + 1, s_axis_tvalid, mem.outstanding);
    rst_n <= 1'b0;
    cams_flush();
    repeat (8) @(posedge clk);
    clear_state();
    if (!mem.quiet()) fail($sformatf("reset round %0d: memory model holds writes in reset", round));

    // A frame and an APB access offered in the first cycle after reset. The
    // frame is discarded because CTRL.ENABLE is clear after reset.
    job         = new_frame(round % CAMERAS, 0);
    job.commits = 0;
    job.fill_random(30);
    job.name = "first cycle";
    cam_push(job);
    rst_n <= 1'b1;
    released = cycle;
    case (round)
      0: begin
        apb.write(cam_reg(2, CAM_IRQ_EN), 32'h5, err);
        if (err) fail("write in the first cycle after reset answered PSLVERR");
        expect_reg(cam_reg(2, CAM_IRQ_EN), '1, 32'h5, "CAM_IRQ_EN written in the first cycle");
      end
      1: begin
        apb.read(REG_ID, data, err);
        if (err || data !== 32'h5553_0101)
          fail($sformatf("read in the first cycle after reset gave %h, error %0d", data, err));
      end
      default: begin
        apb.write(REG_ERR_IRQ_EN, 32'h2, err);
        if (err) fail("write in the first cycle after reset answered PSLVERR");
        expect_reg(REG_ERR_IRQ_EN, '1, 32'h2, "ERR_IRQ_EN written in the first cycle");
      end
    endcase
    wait_sent(job, 5000, "first cycle after reset");
    if (job.beat_time.size() == 0 || job.beat_time[0] != released + 2)
      fail($sformatf(
           "beat offered in the first cycle after reset taken at %0d, expected %0d",
           job.beat_time.size() ? job.beat_time[0] : 0,
           released + 2
           ));

    // Reset values and the empty error log
    expect_reg(REG_CTRL, '1, 0, "CTRL after reset");
    expect_reg(REG_STATUS, '1, 0, "STATUS after reset");
    expect_reg(REG_ERR_IRQ, '1, 0, "ERR_IRQ after reset");
    expect_reg(REG_ERRLOG_COUNT, '1, 0, "ERRLOG_COUNT after reset");
    for (int c = 0; c < CAMERAS; c++) begin
      expect_reg(cam_reg(c, RING_HEAD), '1, 0, "RING_HEAD after reset");
      expect_reg(cam_reg(c, CAM_STATUS), '1, 0, "CAM_STATUS after reset");
      expect_reg(cam_reg(c, CAM_IRQ), '1, 0, "CAM_IRQ after reset");
      expect_reg(cam_reg(c, CAM_FRAMES), '1, 0, "CAM_FRAMES after reset");
    end

    // Normal frames on every camera afterwards
    set_backpressure(80, 80, 80, 2, 12);
    program_defaults();
    pause_readers(0);
    fork
      begin
        for (int c = 0; c < CAMERAS; c++) begin
          automatic int cc = c;
          fork
            for (int k = 0; k < 2; k++)
            send_random(cc, 1 + k, $urandom_range(64, 8), $urandom_range(10, 2));
          join_none
        end
        wait fork;
      end
    join
    wait_done(50_000, $sformatf("reset round %0d", round));
    check_error_log($sformatf("reset round %0d", round));
  end
  set_backpressure(100, 100, 100, 2, 12);
endtask

// ===========================================================================
// W1C write in the cycle hardware sets the bit
// ===========================================================================
// A write takes effect at the end of its first access cycle. The set and
// clear latencies to the interrupt pins are measured first, and each trial
// then puts the write's effect one cycle before, in or after the cycle the
// bit is set. Only the collision leaves the pin high throughout.
//
// Stray responses and the release of held responses are requested at the
// falling edge, because the memory model reads them at the rising edge and a
// request made at that edge would race with it. APB accesses start at the
// rising edge, since the host drives the bus at the falling edge.

// ERR_IRQ.ENTRY, set by a stray write response
task automatic w1c_error_irq();
  longint unsigned        call;
  int                     response_delay;
  int                     set_delay;
  int                     access_delay;
  int                     clear_delay;
  int                     delta;
  int                     aim;
  logic            [31:0] data;

  pause_readers(1);
  while (!mem.quiet()) @(posedge clk);
  repeat (50) @(posedge clk);
  expect_reg(REG_ERR_IRQ, '1, 0, "ERR_IRQ before the test");
  apb.wr(REG_ERR_IRQ_EN, 32'h3);

  // Set and clear latencies, counted from the rising edge before the request
  @(posedge clk);
  call = cycle;
  @(negedge clk);
  mem.send_stray(STRAY_ID);
  wait_irq(-1, 500, "ERR_IRQ set by a stray response");
  repeat (4) @(posedge clk);
  response_delay = int'(seen_response - call);
  set_delay      = int'(seen_err_rise - seen_response);
  pop_strays(1, "W1C calibration");
  repeat (4) @(posedge clk);
  if (irq_err !== 1'b0) fail("irq_err high after ERR_IRQ was cleared");
  clear_delay = int'(seen_err_fall - seen_write_access);
  call        = cycle;
  apb.wr(REG_ERR_IRQ, 32'h0);
  access_delay = int'(seen_write_access - call);
  $display("[%0d] w1c ERR_IRQ: response %0d, set %0d, access %0d, clear %0d cycles", cycle,
           response_delay, set_delay, access_delay, clear_delay);

  for (int offset = -1; offset <= 1; offset++) begin
    // The bit is set before the trial, so the pin shows whether it clears
    mem.send_stray(STRAY_ID);
    wait_irq(-1, 500, "ERR_IRQ set before a trial");
    repeat (20) @(posedge clk);

    // Write effect minus set, both from their requests, is the offset
    delta = response_delay + set_delay - access_delay - clear_delay + offset;
    @(posedge clk);
    fork
      begin
        repeat (delta < 0 ? -delta : 0) @(posedge clk);
        @(negedge clk);
        mem.send_stray(STRAY_ID);
      end
      begin
        bit err;
        repeat (delta > 0 ? delta : 0) @(posedge clk);
        apb.write(REG_ERR_IRQ, 32'h3, err);
        if (err) fail("W1C write to ERR_IRQ answered PSLVERR");
      end
    join
    repeat (20) @(posedge clk);
    aim = int'(seen_write_access + clear_delay) - int'(seen_response + set_delay);
    if (aim != offset)
      fail($sformatf("W1C ERR_IRQ: write landed %0d cycles from the set, aimed at %0d", aim, offset
           ));

    // Write first: the set wins. Same cycle: the bit stays set. Set first: cleared.
    apb.rd(REG_ERR_IRQ, data);
    if (data[0] !== (offset <= 0))
      fail($sformatf(
           "W1C ERR_IRQ %0d cycles after the set: ENTRY reads %0d, expected %0d",
           offset,
           data[0],
           offset <= 0
           ));
    if (offset == 0 && seen_err_fall >= seen_write_access)
      fail("irq_err fell although the W1C write met the set");
    if (offset < 0 && seen_err_rise != seen_response + set_delay)
      fail($sformatf(
           "ERR_IRQ set at %0d, the calibration gave %0d", seen_err_rise, seen_response + set_delay
           ));
    if (offset > 0 && seen_err_fall != seen_write_access + clear_delay)
      fail($sformatf(
           "ERR_IRQ cleared at %0d, the calibration gave %0d",
           seen_err_fall,
           seen_write_access + clear_delay
           ));
    pop_strays(2, $sformatf("W1C ERR_IRQ offset %0d", offset));
    repeat (4) @(posedge clk);
  end
  pause_readers(0);
endtask

// CAM_IRQ.FRAME, set when a frame is published. The write responses of the
// frame are held until a chosen cycle, so publication comes a fixed time
// after their release.
task automatic held_frame(int c, string name);
  usk_tb_frame job;
  set_backpressure(100, 100, 0, 4, 4);
  job = dot_frame(c, 1, name);
  send(job);
  wait_sent(job, 20_000, name);
  wait_bus_quiet(1500);
  if (mem.outstanding == 0) fail($sformatf("%s: no write response held", name));
  @(posedge clk);
endtask

task automatic w1c_camera_irq(int c);
  longint unsigned        call;
  int                     set_delay;
  int                     access_delay;
  int                     clear_delay;
  int                     delta;
  int                     aim;
  logic            [31:0] data;
  usk_ref_ctx             ctx;
  usk_tb_frame            job;

  ctx             = make_ctx(16, 4);
  ctx.label_image = 0;
  program_set(c, 1, ctx);
  select_set(c, 1);
  pause_readers(1);
  apb.wr(cam_reg(c, CAM_IRQ), 32'hf);
  apb.wr(cam_reg(c, CAM_IRQ_EN), 32'h1);

  // Publication latency from the release of the responses
  held_frame(c, "w1c calibration");
  call = cycle;
  @(negedge clk);
  mem.b_valid_percent = 100;
  wait_irq(c, 2000, "CAM_IRQ.FRAME set by a publication");
  repeat (4) @(posedge clk);
  set_delay = int'(seen_cam_rise[c] - call);

  // Clear latency
  call      = cycle;
  apb.wr(cam_reg(c, CAM_IRQ), 32'hf);
  access_delay = int'(seen_write_access - call);
  repeat (4) @(posedge clk);
  if (irq_cam[c] !== 1'b0) fail($sformatf("irq_cam[%0d] high after CAM_IRQ was cleared", c));
  clear_delay = int'(seen_cam_fall[c] - seen_write_access);
  $display("[%0d] w1c CAM_IRQ: publication %0d after release, access %0d, clear %0d cycles", cycle,
           set_delay, access_delay, clear_delay);

  for (int offset = -1; offset <= 1; offset++) begin
    // A published frame sets the bit before the trial
    set_backpressure(100, 100, 100, 4, 4);
    job = dot_frame(c, 1, "w1c before");
    send(job);
    wait_irq(c, 20_000, "CAM_IRQ.FRAME set before a trial");

    held_frame(c, $sformatf("w1c offset %0d", offset));
    delta = set_delay - access_delay - clear_delay + offset;
    call  = cycle + (delta < 0 ? -delta : 0);
    fork
      begin
        repeat (delta < 0 ? -delta : 0) @(posedge clk);
        @(negedge clk);
        mem.b_valid_percent = 100;
      end
      begin
        bit err;
        repeat (delta > 0 ? delta : 0) @(posedge clk);
        apb.write(cam_reg(c, CAM_IRQ), 32'hf, err);
        if (err) fail("W1C write to CAM_IRQ answered PSLVERR");
      end
    join
    repeat (40) @(posedge clk);
    aim = int'(seen_write_access + clear_delay) - int'(call + set_delay);
    if (aim != offset)
      fail($sformatf("W1C CAM_IRQ: write landed %0d cycles from the set, aimed at %0d", aim, offset
           ));

    apb.rd(cam_reg(c, CAM_IRQ), data);
    if (data[0] !== (offset <= 0))
      fail($sformatf(
           "W1C CAM_IRQ %0d cycles after the set: FRAME reads %0d, expected %0d",
           offset,
           data[0],
           offset <= 0
           ));
    if (offset == 0 && seen_cam_fall[c] >= seen_write_access)
      fail($sformatf("irq_cam[%0d] fell although the W1C write met the set", c));
    if (offset < 0 && seen_cam_rise[c] != call + set_delay)
      fail($sformatf(
           "CAM_IRQ.FRAME set at %0d, the calibration gave %0d", seen_cam_rise[c], call + set_delay
           ));
    if (offset > 0 && seen_cam_fall[c] != seen_write_access + clear_delay)
      fail($sformatf(
           "CAM_IRQ.FRAME cleared at %0d, the calibration gave %0d",
           seen_cam_fall[c],
           seen_write_access + clear_delay
           ));
    apb.wr(cam_reg(c, CAM_IRQ), 32'hf);
  end

  set_backpressure(100, 100, 100, 2, 12);
  apb.wr(cam_reg(c, CAM_IRQ_EN), 32'h0);
  pause_readers(0);
  wait_done(50_000, "W1C CAM_IRQ");
endtask

task automatic test_w1c();
  w1c_error_irq();
  w1c_camera_irq(1);
  w1c_camera_irq(3);
  check_error_log("w1c");
endtask

// ===========================================================================
// Dispatch
// ===========================================================================
task automatic test_cover(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_burst": test_reset_burst();
    "w1c":         test_w1c();
    default:       found = 1'b0;
  endcase
endtask
