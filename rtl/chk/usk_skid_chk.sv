// =============================================================================
// usk_skid_chk.sv : handshake and occupancy checks for usk_skid
// =============================================================================

module usk_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam int unsigned ENTRIES = 2;

  logic push;
  logic pop;
  int   held;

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
  else fail("usk_skid: input valid or data changed before ready");

  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && out_data === $past(out_data))
  else fail("usk_skid: output valid or data changed before ready");

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) held <= 0;
    else held <= held + int'(push) - int'(pop);
  end

  a_no_overflow :
  assert property (held <= ENTRIES)
  else fail("usk_skid: more than two entries held");

  a_ready_when_space :
  assert property (settled && held == 0 |-> in_ready)
  else fail("usk_skid: not ready while empty");

  a_no_underflow :
  assert property (out_valid |-> held != 0)
  else fail("usk_skid: output valid while empty");

  a_valid_when_held :
  assert property (held != 0 |-> out_valid)
  else fail("usk_skid: entry held without output valid");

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
        else fail("usk_skid: output out of order or never pushed");
        if (expected.size() != 0) void'(expected.pop_front());
      end
      if (push) expected.push_back(in_data);
    end
  end

endmodule
