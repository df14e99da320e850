// =============================================================================
// usk_ram_banked_chk.sv : write queue and grant checks for usk_ram_banked
// =============================================================================

module usk_ram_banked_chk #(
    parameter int unsigned DEPTH = 8192,
    parameter int unsigned BANKS = 4,
    parameter int unsigned READS = 1,
    parameter int unsigned QUEUE = 8,
    parameter int unsigned SLACK = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [      1:0]                      we,
    input logic [      1:0][  $clog2(DEPTH)-1:0] waddr,
    input logic                                  hold,
    input logic [READS-1:0]                      re,
    input logic [READS-1:0][  $clog2(DEPTH)-1:0] raddr,
    input logic [READS-1:0]                      grant,
    input logic [BANKS-1:0][$clog2(QUEUE+1)-1:0] queue_count
);

  localparam int unsigned BANK_MASK = BANKS - 1;

  int failures = 0;

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  // ===========================================================================
  // Parameters
  // ===========================================================================
  initial begin
    if (BANKS == 0 || (BANKS & BANK_MASK) != 0) fail("usk_ram_banked: BANKS not a power of two");
    if (QUEUE == 0 || (QUEUE & (QUEUE - 1)) != 0) fail("usk_ram_banked: QUEUE not a power of two");
    if (SLACK > QUEUE) fail("usk_ram_banked: SLACK larger than QUEUE");
    if (DEPTH % BANKS != 0) fail("usk_ram_banked: DEPTH not a multiple of BANKS");
  end

  default clocking @(posedge clk);
  endclocking
  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Queue model
  // ===========================================================================
  // The addresses each queue should hold, worked out from the ports: a bank
  // without a read writes its oldest word, queued or incoming, a write to the
  // newest queued address folds into it unless that entry is draining, and
  // every other write is queued.
  typedef logic [$clog2(DEPTH)-1:0] addr_t;

  addr_t shadow        [BANKS][$];
  logic  hold_expected;

  always_comb begin
    hold_expected = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (int'(queue_count[b]) > QUEUE - SLACK) hold_expected = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) shadow[b].delete();
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        bit    read;
        bit    drained;
        bit    tail_open;
        bit    direct;
        int    held;
        addr_t tail;
        read = 1'b0;
        for (int p = 0; p < READS; p++) begin
          if (grant[p] && (int'(raddr[p]) & BANK_MASK) == b) read = 1'b1;
        end
        held = shadow[b].size();

        a_count :
        assert (held == int'(queue_count[b]))
        else
          fail($sformatf(
               "usk_ram_banked: bank %0d holds %0d entries, %0d expected", b, queue_count[b], held
               ));

        drained   = !read && held > 0;
        tail_open = held > 0 && !(drained && held == 1);
        tail      = held > 0 ? shadow[b][held-1] : '0;
        direct    = !read && held == 0;
        if (drained) void'(shadow[b].pop_front());
        for (int l = 0; l < 2; l++) begin
          if (we[l] && (int'(waddr[l]) & BANK_MASK) == b) begin
            if (tail_open && waddr[l] == tail) begin
              // folded into the newest entry
            end else if (direct) begin
              direct = 1'b0;
            end else begin
              shadow[b].push_back(waddr[l]);
            end
          end
        end

        a_no_overflow :
        assert (shadow[b].size() <= QUEUE)
        else fail($sformatf("usk_ram_banked: push into the full queue of bank %0d", b));
        while (shadow[b].size() > QUEUE) void'(shadow[b].pop_back());
      end
    end
  end

  a_hold :
  assert property (hold == hold_expected)
  else fail("usk_ram_banked: hold does not match the queue counts");

  // ===========================================================================
  // Writes
  // ===========================================================================
  a_distinct_writes :
  assert property (we[0] && we[1] |-> waddr[0] != waddr[1])
  else fail("usk_ram_banked: two writes to one address in one clock");

  // ===========================================================================
  // Grants
  // ===========================================================================
  a_grant_port0 :
  assert property (re[0] |-> grant[0])
  else fail("usk_ram_banked: read port 0 not granted");

  for (genvar p = 0; p < READS; p++) begin : g_port
    logic blocked;

    always_comb begin
      blocked = 1'b0;
      for (int q = 0; q < p; q++) begin
        if (re[q] && (int'(raddr[q]) & BANK_MASK) == (int'(raddr[p]) & BANK_MASK)) begin
          blocked = 1'b1;
        end
      end
    end

    a_grant :
    assert property (grant[p] == (re[p] && !blocked))
    else fail($sformatf("usk_ram_banked: wrong grant on read port %0d", p));
  end

endmodule
