// =============================================================================
// usk_tb_tests_errs.svh : injection, repeated-error and cut-line cases
// =============================================================================

// ===========================================================================
// Shared setup
// ===========================================================================
task automatic errs_setup();
  for (int c = 0; c < CAMERAS; c++) begin
    usk_ref_ctx ctx;
    ctx             = make_ctx(INJECT_WIDTH, INJECT_HEIGHT);
    ctx.label_image = 0;
    program_set(c, 1, ctx);
    select_set(c, 1);
  end
  apb.wr(REG_ERR_IRQ, 3);
  apb.wr(REG_ECC_CORR, 0);
  apb.wr(REG_ECC_UNCORR, 0);
  ecc_corrected_seen   = 0;
  ecc_uncorrected_seen = 0;
  poisoned_seen        = 0;
endtask

// ===========================================================================
// inject_range
// ===========================================================================
// A bit number at or above the chosen memory's codeword width, and memory
// numbers 6 and 7, are refused: INJECT reads back with ARM clear and REFUSED
// set, and a frame behind the write sees no error. The top bit of each
// codeword is still taken.
task automatic test_inject_range();
  usk_tb_frame        job;
  logic        [31:0] data;
  logic        [31:0] single;
  logic        [31:0] double;
  int                 width;
  int                 refused;
  string              what;

  errs_setup();
  refused = 0;
  for (int memory = 0; memory < 8; memory++) begin
    width  = (memory < INJECT_MEMORIES) ? CODEWORD_BITS[memory] : 0;
    single = {27'b0, 1'b0, 3'(memory), 1'b1};
    double = {27'b0, 1'b1, 3'(memory), 1'b1};
    what   = $sformatf("inject range memory %0d", memory);

    apb.wr(REG_INJECT_BITS, {6'b0, 10'd0, 6'b0, 10'(width)});
    apb.wr(REG_INJECT, single);
    expect_reg(REG_INJECT, '1, {26'b0, 1'b1, 1'b0, 3'(memory), 1'b0}, {what, ": first bit"});
    apb.wr(REG_INJECT_BITS, {6'b0, 10'(width), 6'b0, 10'd0});
    apb.wr(REG_INJECT, double);
    expect_reg(REG_INJECT, '1, {26'b0, 1'b1, 1'b1, 3'(memory), 1'b0}, {what, ": second bit"});
    refused += 2;

    // Nothing armed reaches the memory in the next frame
    send_inject_frame(memory % CAMERAS, memory[0], -1, 0, {what, " frame"}, job);
    wait_done(50_000, what);
    expect_reg(REG_INJECT, 32'h1, 0, {what, ": ARM after a frame"});
    expect_reg(REG_ECC_CORR, '1, 0, {what, ": ECC_CORR"});
    expect_reg(REG_ECC_UNCORR, '1, 0, {what, ": ECC_UNCORR"});
    check_error_log(what);
  end

  // The top bit of a codeword is taken after a refusal
  apb.wr(REG_INJECT_BITS, {6'b0, 10'd0, 6'b0, 10'(CODEWORD_BITS[MEM_RUN_MARKS] - 1)});
  apb.wr(REG_INJECT, {27'b0, 1'b0, 3'(MEM_RUN_MARKS), 1'b1});
  apb.rd(REG_INJECT, data);
  if (data[5] || !data[0]) fail($sformatf("inject range: top bit of memory 5 reads %h", data));
  for (int tries = 0; tries < 3 && data[0]; tries++) begin
    send_inject_frame(tries % CAMERAS, tries[0], MEM_RUN_MARKS, 0, "inject range top bit", job);
    wait_done(50_000, "inject range top bit");
    apb.rd(REG_INJECT, data);
  end
  if (data[0]) fail("inject range: the top-bit injection was never applied");
  expect_reg(REG_ECC_CORR, '1, 1, "inject range top bit: ECC_CORR");
  check_error_log("inject range top bit");
  apb.wr(REG_INJECT, 0);
  $display("[%0d] inject_range: %0d writes refused", cycle, refused);
endtask

// ===========================================================================
// inject_twice
// ===========================================================================
// Two double-bit injections into one memory, the second armed as soon as
// the first reads back applied, give two ECC_DOUBLE entries and count two
// in ECC_UNCORR and in the frame-end records.
task automatic test_inject_twice();
  usk_tb_frame        job;
  logic        [31:0] data;
  logic        [31:0] arm;
  longint             event_cycle[$];
  int                 applied;
  int                 memory;
  bit                 watching;
  string              what;

  memory = MEM_MERGE_LOG;
  void'($value$plusargs("twice_memory=%d", memory));
  what = $sformatf("inject twice memory %0d", memory);
  errs_setup();
  watching = 1;

  // The error flags are internal, so a netlist cannot run this test
`ifdef USK_GATE_LEVEL
  fail({what, ": the netlist has no internal error flags to watch"});
`else
  fork
    while (watching) begin
      @(posedge clk);
      if (dut.table_ecc_uncorr || dut.store_ecc_uncorr) event_cycle.push_back(cycle);
    end
  join_none
`endif

  arm = {27'b0, 1'b1, 3'(memory), 1'b1};
  apb.wr(REG_INJECT_BITS, {6'b0, 10'd9, 6'b0, 10'd4});
  apb.wr(REG_INJECT, arm);
  applied = 0;
  for (int tries = 0; tries < 4 && applied < 2; tries++) begin
    send_inject_frame(0, tries[0], memory, 1, what, job);
    while (!job.started) @(posedge clk);
    while (applied < 2 && !all_done()) begin
      apb.rd(REG_INJECT, data);
      if (!data[0]) begin
        applied++;
        if (applied == 1) apb.wr(REG_INJECT, arm);
      end
    end
    wait_done(50_000, what);
  end
  watching = 0;
  send_inject_frame(0, 0, -1, 0, {what, " then clean"}, job);
  wait_done(50_000, what);

  if (applied != 2) fail($sformatf("%s: %0d injections applied", what, applied));
  if (event_cycle.size() == 2)
    $display("[%0d] %s: errors %0d cycles apart", cycle, what, event_cycle[1] - event_cycle[0]);
  else fail($sformatf("%s: %0d uncorrectable events seen", what, event_cycle.size()));
  expect_reg(REG_INJECT, 32'h1, 0, {what, ": INJECT.ARM"});
  expect_reg(REG_ECC_UNCORR, '1, 2, {what, ": ECC_UNCORR"});
  if (ecc_uncorrected_seen != 2)
    fail($sformatf("%s: frame-end records count %0d uncorrected errors", what, ecc_uncorrected_seen
         ));
  if (poisoned_seen != 0) fail($sformatf("%s: %0d poisoned records", what, poisoned_seen));
  // Free lists may be read ahead of the frame that takes the label
  expect_error(ERR_ECC_DOUBLE, 0, 0, memory, 1, 0, memory == MEM_FREE_LISTS);
  expect_error(ERR_ECC_DOUBLE, 0, 0, memory, 1, 0, memory == MEM_FREE_LISTS);
  check_error_log(what);
endtask

// ===========================================================================
// tail_cut
// ===========================================================================
// A frame of 16 x 2 whose last line runs one beat long without TLAST. The
// frame ends with its last pixel and logs LONG_LINE. In case timeout the
// camera then idles past the set's timeout, which releases the grant, and
// its two late beats are dropped as lines after H (EXTRA_LINE). In case sof
// the next frame starts at once, which releases the grant with no entry.
// Neither cuts the first frame.
task automatic test_tail_cut();
  usk_ref_ctx      ctx;
  usk_tb_frame     job;
  usk_tb_frame     next;
  string           tail_case;
  longint unsigned when;
  logic     [47:0] data;

  tail_case = "timeout";
  void'($value$plusargs("tail_case=%s", tail_case));
  ctx         = make_ctx(16, 2);
  ctx.timeout = 100;
  apb.wr(REG_ERR_IRQ, 3);
  program_set(0, 1, ctx);
  select_set(0, 1);

  job = new_frame(0, 1);
  job.fill_random(40);
  job.fault       = FAULT_LONG;
  job.fault_row   = 1;
  job.fault_beats = 1;
  job.name        = {"tail cut ", tail_case};
  job.seq         = next_seq[0];
  next_seq[0]++;
  job.build_model();
  expected[0].push_back(job);
  limg_prepare(job);
  expect_error(ERR_LONG_LINE, 0, job.seq, 1);
  job.beat_time = new[8];

  // Row 0, then row 1 with a fifth beat and no TLAST
  for (int b = 0; b < 4; b++) begin
    for (int lane = 0; lane < 4; lane++) data[12*lane+:12] = job.pixel(4 * b + lane, 0);
    cam0.send_beat(data, b == 0, b == 3, when);
    job.beat_time[b] = when;
  end
  cam0.blank(40);
  for (int b = 0; b < 5; b++) begin
    for (int lane = 0; lane < 4; lane++)
      data[12*lane+:12] = (b < 4) ? job.pixel(4 * b + lane, 1) : 12'hfff;
    cam0.send_beat(data, 1'b0, 1'b0, when);
    if (b < 4) job.beat_time[4+b] = when;
  end

  if (tail_case == "sof") begin
    cam0.blank(1);
    next = new_frame(0, 1);
    next.fill_random(40);
    next.name = "tail cut, next frame";
    send(next);
  end else begin
    expect_error(ERR_EXTRA_LINE, 0, job.seq, 0);
    cam0.blank(300);
    for (int b = 0; b < 2; b++) begin
      data = {$urandom, $urandom};
      cam0.send_beat(data, 1'b0, b == 1, when);
    end
    cam0.blank(1);
  end

  wait_done(50_000, job.name);
  check_error_log(job.name);
endtask
