// =============================================================================
// usk_fifo_chk.sv : handshake and occupancy checks for usk_fifo
// =============================================================================

module usk_fifo_chk #(
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned DEPTH    = 16,
    parameter bit          CREDITED = 1'b0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Failures are also counted, for the testbench to read
  int failures = 0;

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  // Ready may stay low for the first cycle after reset
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  default clocking @(posedge clk);
  endclocking
  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_in_held :
  assert property (in_valid && !in_ready |=> in_valid && in_data === $past(in_data))
  else fail("usk_fifo: input valid or data changed before ready");

  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && out_data === $past(out_data))
  else fail("usk_fifo: output valid or data changed before ready");

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  a_no_overflow :
  assert property (count <= COUNT_W'(DEPTH))
  else fail("usk_fifo: count past depth");

  a_ready_when_space :
  assert property (settled && count < COUNT_W'(DEPTH) |-> in_ready)
  else fail("usk_fifo: not ready with space left");

  // A credited writer never meets a full FIFO, and an uncredited one may push
  // beside a pop when full
  if (CREDITED) begin : g_credited
    a_credited_room :
    assert property (in_valid |-> in_ready)
    else fail("usk_fifo: credited writer pushed into a full FIFO");
  end else begin : g_uncredited
    a_full_push_pop :
    assert property (count == COUNT_W'(DEPTH) && pop |-> in_ready)
    else fail("usk_fifo: full FIFO refused a push beside a pop");
  end

  a_no_underflow :
  assert property (out_valid |-> count != '0)
  else fail("usk_fifo: output valid while empty");

  a_count :
  assert property (##1 count == $past(count) + COUNT_W'($past(push)) - COUNT_W'($past(pop)))
  else fail("usk_fifo: count does not follow pushes and pops");

  // ===========================================================================
  // Data order
  // ===========================================================================
  // Compared with ===, because callers may push words with unknown don't-care
  // fields.
  logic [WIDTH-1:0] expected[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop) begin
        a_order :
        assert (expected.size() != 0 && out_data === expected[0])
        else fail("usk_fifo: output out of order or never pushed");
        if (expected.size() != 0) void'(expected.pop_front());
      end
      if (push) expected.push_back(in_data);
    end
  end

endmodule
