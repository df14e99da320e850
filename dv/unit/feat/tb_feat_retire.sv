// =============================================================================
// tb_feat_retire.sv : feature store done and link queue testbench
// =============================================================================

`timescale 1ns / 1ps

// The feature store builds the queues at 32 dones and 16 links
`ifndef TB_DONE_DEPTH
`define TB_DONE_DEPTH 32
`endif
`ifndef TB_LINK_DEPTH
`define TB_LINK_DEPTH 16
`endif

module tb_feat_retire;
  import usk_pkg::*;
  import usk_feat_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int unsigned DONE_DEPTH = `TB_DONE_DEPTH;
  localparam int unsigned LINK_DEPTH = `TB_LINK_DEPTH;
  localparam int unsigned DONE_W = $bits(usk_done_t);
  localparam int unsigned LINK_W = $bits(usk_link_pair_t);
  localparam longint unsigned WATCHDOG = 10000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned RATE_WARMUP = 64;
  localparam int unsigned RATE_CYCLES = 1000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned DONE_PORT = 0;
  localparam int unsigned LINK_PORT = 1;

  typedef enum int {
    READY_RANDOM,
    READY_BURST,
    READY_HIGH
  } ready_mode_e;

  // A done as the port must show it, and the links pushed in earlier cycles
  typedef struct {
    usk_done_t       data;
    int              link_mark;
    longint unsigned pushed;
  } exp_done_t;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  usk_done_if done_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_limg_if limg_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic           [DONE_LANES-1:0] done_push = '0;
  usk_done_t      [DONE_LANES-1:0] done_entry = '0;
  logic           [DONE_POP_W-1:0] done_pop;
  logic                            link_push = 1'b0;
  usk_link_pair_t                  link_entry = '0;
  logic                            link_pop;
  logic                            link_pending;
  logic           [     ROB_W-1:0] rob_tail;
  logic           [       ROB_W:0] rob_free;
  logic                            done_ready = 1'b0;
  logic                            link_ready = 1'b0;

  // The run side is left idle: nothing is allocated or filled, and the
  // run port is always ready
  usk_feat_retire #(
      .DONE_DEPTH(DONE_DEPTH),
      .LINK_DEPTH(LINK_DEPTH)
  ) u_retire (
      .clk           (clk),
      .rst_n         (rst_n),
      .rob_alloc     ('0),
      .rob_list      ('0),
      .rob_open      (1'b0),
      .hot_valid     (1'b0),
      .hot_pid       ('0),
      .capture_valid (1'b0),
      .capture_pid   ('0),
      .rob_tail      (rob_tail),
      .rob_free      (rob_free),
      .rob_fill      ('0),
      .rob_fill_pair ('0),
      .rob_fill_index('0),
      .rob_fill_pid  ('0),
      .done_push     (done_push),
      .done_entry    (done_entry),
      .done_pop      (done_pop),
      .link_push     (link_push),
      .link_entry    (link_entry),
      .link_pop      (link_pop),
      .link_pending  (link_pending),
      .done          (done_if.src),
      .limg          (limg_if.store)
  );

  assign done_if.ready      = done_ready;
  assign limg_if.link_ready = link_ready;
  assign limg_if.run_ready  = 1'b1;

  // ===========================================================================
  // Stimulus controls
  // ===========================================================================
  bit                               bursty = 1'b0;
  int unsigned                      seed_base = 0;
  int                               phase = 0;
  int                               phase_seeded = -1;
  bit                               pushing = 1'b0;
  int                               pair_pct = 80;
  int                               single_pct = 10;
  int                               end_pct = 0;
  int                               link_pct = 0;
  int                               reset_request = 0;
  bit                               lead_link = 1'b0;
  bit                               measure = 1'b0;

  // Ready of the done port and of the link port
  ready_mode_e                      ready_mode              [         2];
  int                               ready_hold              [         2];
  bit                               ready_level             [         2];
  int                               ready_left              [         2];

  // ===========================================================================
  // Model and figures
  // ===========================================================================
  exp_done_t                        exp_done                [         $];
  usk_link_pair_t                   exp_link                [         $];
  int                               credits = DONE_DEPTH;
  int                               links_out = 0;
  int                               links_pushed = 0;
  int                               links_taken = 0;
  int unsigned                      done_tag = 0;
  int unsigned                      link_tag = 0;

  bit                               held = 1'b0;
  logic            [DONE_LANES-1:0] held_valid;
  usk_done_t       [DONE_LANES-1:0] held_data;
  int                               reset_age = 0;

  int                               errors = 0;
  longint unsigned                  cycle = 0;
  longint unsigned                  last_move = 0;
  int                               dones_pushed = 0;
  int                               dones_taken = 0;
  int                               dones_dropped = 0;
  int                               links_dropped = 0;
  int                               pairs_taken = 0;
  int                               ends_taken = 0;
  int                               ends_pushed             [DONE_LANES];
  int                               ready_low_valid = 0;
  int                               credit_stalls = 0;
  int                               most_outstanding = 0;
  longint unsigned                  least_latency = 1 << 30;
  int                               links_total = 0;
  int                               links_taken_total = 0;
  int                               link_stalls = 0;
  int                               behind_link = 0;
  int                               order_waits = 0;
  int                               resets_seen = 0;
  int                               rate_cycles = 0;
  int                               rate_taken = 0;
  int                               rate_short = 0;

  function automatic void count_error();
    errors++;
    if (errors >= ERROR_LIMIT) begin
      $error("FAIL tb_feat_retire: stopped after %0d errors", errors);
      $finish;
    end
  endfunction

  function automatic void clear_model();
    dones_dropped += exp_done.size();
    links_dropped += exp_link.size();
    exp_done.delete();
    exp_link.delete();
    credits      = DONE_DEPTH;
    links_out    = 0;
    links_pushed = 0;
    links_taken  = 0;
    held         = 1'b0;
  endfunction

  // Random bits in every field, with a serial number in the area
  function automatic usk_done_t random_done(input bit frame_end, input int unsigned tag);
    logic      [DONE_W-1:0] bits;
    usk_done_t              d;
    bits = '0;
    for (int i = 0; i < (DONE_W + 31) / 32; i++) bits = (bits << 32) | DONE_W'($urandom);
    d           = usk_done_t'(bits);
    d.frame_end = frame_end;
    d.feat.area = tag;
    return d;
  endfunction

  function automatic usk_link_pair_t random_link(input int unsigned tag);
    logic           [LINK_W-1:0] bits;
    usk_link_pair_t              p;
    bits = '0;
    for (int i = 0; i < (LINK_W + 31) / 32; i++) bits = (bits << 32) | LINK_W'($urandom);
    p              = usk_link_pair_t'(bits);
    p.valid        = $urandom % 2 == 1 ? 2'b11 : 2'b01;
    p.entry[0].pid = PID_W'(tag);
    return p;
  endfunction

  function automatic int stretch();
    if (bursty && $urandom % 4 == 0) return 100 + $urandom % 201;
    return 1 + $urandom % 40;
  endfunction

  // ===========================================================================
  // Port checks and scoreboard
  // ===========================================================================
  // Sampled at the rising edge, so every input is the one driven for the
  // cycle that ends there
  function automatic void check_cycle();
    int unsigned lanes;
    int unsigned taken;
    bit          link_taken;
    usk_done_t   want;

    cycle++;
    if (!rst_n) begin
      // The first cycle of reset may still show the state from before it
      reset_age++;
      if (reset_age > 1 && (done_if.valid != '0 || limg_if.link_valid != '0)) begin
        $error("valid during reset: done %b, link %b", done_if.valid, limg_if.link_valid);
        count_error();
      end
      return;
    end
    if (reset_age > 0) begin
      if (done_if.valid != '0 || limg_if.link_valid != '0) begin
        $error("valid in the first cycle after reset: done %b, link %b", done_if.valid,
               limg_if.link_valid);
        count_error();
      end
      reset_age = 0;
    end
    if (limg_if.run_valid != '0) begin
      $error("label image run %b with no run allocated", limg_if.run_valid);
      count_error();
    end

    // Link port
    link_taken = limg_if.link_valid != '0 && link_ready;
    if (link_pop !== link_taken) begin
      $error("link_pop %b with link valid %b and ready %b", link_pop, limg_if.link_valid,
             link_ready);
      count_error();
    end
    if (link_taken) begin
      if (exp_link.size() == 0) begin
        $error("link taken with nothing expected: valid %b", limg_if.link_valid);
        count_error();
      end else begin
        usk_link_pair_t pair;
        pair = exp_link.pop_front();
        if (limg_if.link_valid !== pair.valid) begin
          $error("link %0d lanes %b, want %b", links_taken_total, limg_if.link_valid, pair.valid);
          count_error();
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (pair.valid[lane] && limg_if.link[lane] !== pair.entry[lane]) begin
            $error("link %0d lane %0d:\n got %p\n want %p", links_taken_total, lane,
                   limg_if.link[lane], pair.entry[lane]);
            count_error();
          end
        end
      end
      links_taken++;
      links_taken_total++;
      last_move = cycle;
    end
    if (link_pop === 1'b1) links_out--;

    // Done port rules
    if (done_if.valid[1] && !done_if.valid[0]) begin
      $error("done on lane 1 alone");
      count_error();
    end
    if (done_if.valid[1] && done_if.data[1].frame_end) begin
      $error("frame end in done lane 1");
      count_error();
    end
    if (done_if.valid[1] && done_if.data[0].frame_end) begin
      $error("frame end shares its done transfer");
      count_error();
    end
    if (held) begin
      if (done_if.valid !== held_valid) begin
        $error("done lanes %b changed while held, were %b", done_if.valid, held_valid);
        count_error();
      end
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (held_valid[lane] && done_if.data[lane] !== held_data[lane]) begin
          $error("done lane %0d data changed while held", lane);
          count_error();
        end
      end
    end
    held       = done_if.valid != '0 && !done_ready;
    held_valid = done_if.valid;
    held_data  = done_if.data;

    // A done pushed after a link waits until that link is taken
    lanes      = done_if.valid[1] ? 2 : done_if.valid[0] ? 1 : 0;
    if (lanes > exp_done.size()) begin
      $error("done lanes %b with %0d expected", done_if.valid, exp_done.size());
      count_error();
      lanes = exp_done.size();
    end
    if (lanes > 0 && exp_done[lanes-1].link_mark > links_taken) begin
      $error("done offered with %0d of the %0d links pushed before it taken", links_taken,
             exp_done[lanes-1].link_mark);
      count_error();
    end
    if (exp_done.size() > 0 && exp_done[$].link_mark > links_taken) behind_link++;
    if (exp_done.size() > 0 && exp_done[0].link_mark > links_taken) order_waits++;
    if (done_if.valid[0] && !done_ready) ready_low_valid++;

    // Taken dones against the expected order
    taken = done_ready ? lanes : 0;
    if (done_pop !== DONE_POP_W'(taken)) begin
      $error("done_pop %0d with %0d lanes taken", done_pop, taken);
      count_error();
    end
    for (int lane = 0; lane < int'(taken); lane++) begin
      want = exp_done[0].data;
      if (cycle - exp_done[0].pushed < least_latency) least_latency = cycle - exp_done[0].pushed;
      void'(exp_done.pop_front());
      if (done_if.data[lane] !== want) begin
        $error("done %0d on lane %0d:\n got %p\n want %p", dones_taken, lane, done_if.data[lane],
               want);
        count_error();
      end
      if (want.frame_end) ends_taken++;
      dones_taken++;
    end
    if (taken == 2) pairs_taken++;
    if (taken > 0) last_move = cycle;
    if (measure) begin
      rate_cycles++;
      rate_taken += taken;
    end
    credits += int'(done_pop);

    // Pushes of the cycle. The queue holds the stored form, which drops the
    // gray fields without GRAY_STATS, so a done is expected as stored and
    // loaded back. Dones pushed with a link in the same cycle are not ordered
    // behind it.
    for (int lane = 0; lane < DONE_LANES; lane++) begin
      if (done_push[lane]) begin
        exp_done.push_back('{done_load(done_store(done_entry[lane])), links_pushed, cycle});
        credits--;
        dones_pushed++;
        last_move = cycle;
      end
    end
    if (done_push[1] && !done_push[0]) begin
      $error("testbench pushed lane 1 alone");
      count_error();
    end
    if (link_push) begin
      exp_link.push_back(link_entry);
      links_pushed++;
      links_total++;
      links_out++;
      last_move = cycle;
    end
    if (credits < 0 || links_out > int'(LINK_DEPTH)) begin
      $error("testbench over its credits: %0d dones, %0d links", credits, links_out);
      count_error();
    end
    if (int'(DONE_DEPTH) - credits > most_outstanding) most_outstanding = DONE_DEPTH - credits;

    if (cycle - last_move > WATCHDOG) begin
      $error("FAIL tb_feat_retire: nothing moved for %0d cycles, %0d dones and %0d links waiting",
             WATCHDOG, exp_done.size(), exp_link.size());
      $finish;
    end
  endfunction

  always @(posedge clk) check_cycle();

  // ===========================================================================
  // Drivers
  // ===========================================================================
  // Driven at the falling edge, so the credits returned in a cycle are used
  // from the next one, as a registered sender would
  function automatic bit next_ready(input int unsigned port);
    bit ready;
    if (ready_hold[port] > 0) begin
      ready_hold[port]--;
      ready = 1'b0;
    end else if (ready_mode[port] == READY_HIGH) begin
      ready = 1'b1;
    end else if (ready_mode[port] == READY_RANDOM) begin
      ready = $urandom % 2 == 1;
    end else begin
      if (ready_left[port] == 0) begin
        ready_level[port] = !ready_level[port];
        ready_left[port]  = stretch();
      end
      ready_left[port]--;
      ready = ready_level[port];
    end
    return ready;
  endfunction

  function automatic void drive_cycle();
    int unsigned roll;
    int          want;
    bit          end_used;
    bit          frame_end;

    if (phase != phase_seeded) begin
      void'($urandom(seed_base + 1000 * phase));
      phase_seeded = phase;
    end

    if (reset_request > 0) begin
      reset_request--;
      rst_n      = 1'b0;
      done_push  = '0;
      link_push  = 1'b0;
      done_ready = 1'($urandom % 2);
      link_ready = 1'($urandom % 2);
      clear_model();
      return;
    end
    rst_n      = 1'b1;
    done_ready = next_ready(DONE_PORT);
    link_ready = next_ready(LINK_PORT);

    // Dones, up to the credits held
    want       = 0;
    if (pushing) begin
      roll = $urandom % 100;
      if (roll < pair_pct) want = 2;
      else if (roll < pair_pct + single_pct) want = 1;
    end
    if (lead_link) want = 0;
    if (measure && want == 2 && credits < 2) rate_short++;
    if (want > credits) begin
      credit_stalls++;
      want = credits;
    end
    end_used = 1'b0;
    for (int lane = 0; lane < DONE_LANES; lane++) begin
      if (lane < want) begin
        frame_end        = !end_used && $urandom % 100 < end_pct;
        end_used         = end_used || frame_end;
        done_entry[lane] = random_done(frame_end, done_tag);
        done_tag++;
        if (frame_end) ends_pushed[lane]++;
      end else begin
        done_entry[lane] = random_done(1'($urandom % 2), 32'hffff_0000 | ($urandom % 65536));
      end
      done_push[lane] = lane < want;
    end

    // Links, up to LINK_DEPTH outstanding
    link_push = 1'b0;
    if (pushing && (lead_link || link_pct > 0 && $urandom % 100 < link_pct)) begin
      if (links_out < int'(LINK_DEPTH)) link_push = 1'b1;
      else link_stalls++;
    end
    lead_link  = 1'b0;
    link_entry = random_link(link_tag);
    if (link_push) link_tag++;
  endfunction

  always @(negedge clk) drive_cycle();

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic run_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic start_phase(input int number, input string name);
    phase = number;
    $display("phase %s (cycle %0d)", name, cycle);
  endtask

  // Take everything queued, then check that every credit is back
  task automatic drain(input string name);
    int taken_before;
    taken_before          = dones_taken;
    pushing               = 1'b0;
    measure               = 1'b0;
    ready_mode[DONE_PORT] = READY_HIGH;
    ready_mode[LINK_PORT] = READY_HIGH;
    ready_hold[DONE_PORT] = 0;
    ready_hold[LINK_PORT] = 0;
    while (exp_done.size() > 0 || exp_link.size() > 0) @(posedge clk);
    run_cycles(20);
    if (exp_done.size() > 0 || exp_link.size() > 0 || credits != int'(DONE_DEPTH) ||
        links_out != 0) begin
      $error("%s: not drained, %0d dones and %0d links left, %0d of %0d credits, %0d links out",
             name, exp_done.size(), exp_link.size(), credits, DONE_DEPTH, links_out);
      count_error();
    end
    $display("phase %s drained: %0d dones taken in total, %0d in the drain", name, dones_taken,
             dones_taken - taken_before);
  endtask

  task automatic traffic_mix();
    pair_pct              = 70;
    single_pct            = 15;
    end_pct               = 10;
    link_pct              = 25;
    ready_mode[DONE_PORT] = bursty ? READY_BURST : READY_RANDOM;
    ready_mode[LINK_PORT] = bursty ? READY_BURST : READY_RANDOM;
    pushing               = 1'b1;
  endtask

  initial begin
    string name;
    string missed;
    int    at;

    bursty = $test$plusargs("bursty");
    name = $sformatf("%s, depths %0d/%0d", bursty ? "bursty" : "random", DONE_DEPTH, LINK_DEPTH);
    seed_base = $urandom;
    ends_pushed = '{default: 0};
    ready_mode = '{default: READY_HIGH};
    ready_hold = '{default: 0};
    ready_level = '{default: 1'b0};
    ready_left = '{default: 0};
    reset_request = RESET_CYCLES + 1;
    run_cycles(RESET_CYCLES + 4);

    // Ready at random on every cycle, two dones on most cycles
    start_phase(1, "a: random ready");
    pair_pct              = 80;
    single_pct            = 10;
    ready_mode[DONE_PORT] = bursty ? READY_BURST : READY_RANDOM;
    pushing               = 1'b1;
    run_cycles(1500);
    drain("a");

    // Ready low and high in stretches
    start_phase(2, "b: ready in bursts");
    ready_mode[DONE_PORT] = READY_BURST;
    pushing               = 1'b1;
    run_cycles(2000);
    drain("b");

    // Two dones every cycle with ready always high
    start_phase(3, "c: two dones a clock");
    pair_pct              = 100;
    single_pct            = 0;
    ready_mode[DONE_PORT] = READY_HIGH;
    pushing               = 1'b1;
    run_cycles(RATE_WARMUP);
    measure = 1'b1;
    run_cycles(RATE_CYCLES);
    measure = 1'b0;
    drain("c");
    $display("two a clock: %0d dones in %0d cycles, %0d cycles short of credits", rate_taken,
             rate_cycles, rate_short);
    if (rate_cycles == 0 || rate_taken != 2 * rate_cycles || rate_short != 0) begin
      $error("%0d dones taken in %0d cycles with ready high, %0d cycles short of credits",
             rate_taken, rate_cycles, rate_short);
      count_error();
    end

    // Frame ends and links. Each later round starts from empty queues with a
    // link alone and the link port held off long enough to fill its queue, so
    // the oldest done waits behind a link.
    start_phase(4, "d: frame ends and links");
    traffic_mix();
    run_cycles(1000);
    for (int round = 0; round < 4; round++) begin
      drain("d");
      lead_link             = 1'b1;
      ready_hold[LINK_PORT] = 4 * LINK_DEPTH;
      traffic_mix();
      run_cycles(250);
    end
    drain("d");

    // Reset under traffic, then the queue filled from the first cycle after it
    start_phase(5, "e: reset under traffic");
    traffic_mix();
    at = 200 + $urandom % 400;
    run_cycles(at);
    pair_pct              = 100;
    single_pct            = 0;
    end_pct               = 0;
    link_pct              = 0;
    ready_hold[DONE_PORT] = DONE_DEPTH / 2 + 4;
    reset_request         = RESET_CYCLES;
    resets_seen++;
    while (reset_request > 0) @(posedge clk);
    run_cycles(DONE_DEPTH / 2 + 4);
    traffic_mix();
    run_cycles(1500);
    drain("e");

    // Summary
    $display("dones: %0d pushed, %0d taken, %0d pairs, %0d frame ends (%0d pushed in lane 1)",
             dones_pushed, dones_taken, pairs_taken, ends_taken, ends_pushed[1]);
    $display("links: %0d pushed, %0d taken, %0d cycles at the link limit", links_total,
             links_taken_total, link_stalls);
    $display("cycles: %0d ready low while valid, %0d short of credits", ready_low_valid,
             credit_stalls);
    $display("cycles with dones behind a link: %0d, with the oldest done behind one: %0d",
             behind_link, order_waits);
    $display("most dones outstanding %0d of %0d, fewest cycles from push to take %0d",
             most_outstanding, DONE_DEPTH, least_latency);
    $display("dropped by the reset: %0d dones, %0d links", dones_dropped, links_dropped);
    if (dones_pushed != dones_taken + dones_dropped) begin
      $error("%0d dones pushed, %0d taken and %0d dropped", dones_pushed, dones_taken,
             dones_dropped);
      count_error();
    end
    if (links_total != links_taken_total + links_dropped) begin
      $error("%0d links pushed, %0d taken and %0d dropped", links_total, links_taken_total,
             links_dropped);
      count_error();
    end
    // Cases the stimulus must reach
    missed = "";
    if (pairs_taken == 0) missed = {missed, " pairs"};
    if (ends_pushed[0] == 0 || ends_pushed[1] == 0) missed = {missed, " frame-end-lanes"};
    if (ready_low_valid == 0) missed = {missed, " ready-low"};
    if (credit_stalls == 0) missed = {missed, " full-credits"};
    if (link_stalls == 0) missed = {missed, " link-limit"};
    if (behind_link == 0 || order_waits == 0) missed = {missed, " link-order"};
    if (missed != "") begin
      $error("stimulus never reached:%s", missed);
      count_error();
    end
    if (errors == 0) $display("PASS tb_feat_retire %s", name);
    else $error("FAIL tb_feat_retire %s: %0d errors", name, errors);
    $finish;
  end

endmodule
