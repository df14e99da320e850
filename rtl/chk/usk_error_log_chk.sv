// =============================================================================
// usk_error_log_chk.sv : error log occupancy and loss checks
// =============================================================================

module usk_error_log_chk
  import usk_pkg::*;
#(
    parameter int unsigned DEPTH       = 16,
    parameter int unsigned LOG_SOURCES = 6
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic     [    LOG_SOURCES-1:0] event_valid,
    input usk_err_t [    LOG_SOURCES-1:0] event_err,
    input usk_err_t                       head,
    input logic     [    LOG_SOURCES-1:0] accept,
    input logic                           pop,
    input logic     [$clog2(DEPTH+1)-1:0] count,
    input logic     [               15:0] lost,
    input logic                           head_valid,
    input logic     [                1:0] irq_status,
    input logic                           irq_err,
    input logic     [     ECC_LOST_W-1:0] labeler_lost
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic [LEVEL_W-1:0] pushes;
  logic [LEVEL_W-1:0] losses;
  logic               popped;

  always_comb begin
    pushes = '0;
    losses = '0;
    for (int i = 0; i < LOG_SOURCES; i++) begin
      pushes = pushes + LEVEL_W'(accept[i]);
      losses = losses + LEVEL_W'(event_valid[i] && !accept[i]);
    end
  end

  assign popped = pop && (count != '0);

  default clocking @(posedge clk);
  endclocking
  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  a_depth :
  assert property (count <= LEVEL_W'(DEPTH))
  else $error("usk_error_log: count past depth");

  a_head_valid :
  assert property (head_valid == (count != '0))
  else $error("usk_error_log: head valid disagrees with count");

  a_count :
  assert property (##1 count == $past(count) + $past(pushes) - LEVEL_W'($past(popped)))
  else $error("usk_error_log: count does not follow pushes and pops");

  a_accept_only_events :
  assert property ((accept & ~event_valid) == '0)
  else $error("usk_error_log: accepted an entry that did not arrive");

  a_loss_only_when_full :
  assert property (losses != '0 |-> count + pushes - LEVEL_W'(popped) == LEVEL_W'(DEPTH))
  else $error("usk_error_log: entry lost while space was left");

  // ===========================================================================
  // Lost count and interrupts
  // ===========================================================================
  // Entries the log had no room for and errors lost in front of it count alike
  logic [16:0] lost_next;

  assign lost_next = 17'(lost) + 17'(losses) + 17'(labeler_lost);

  a_lost_counts :
  assert property (##1 lost == ($past(lost_next) > 17'hFFFF ? 16'hFFFF : 16'($past(lost_next))))
  else $error("usk_error_log: lost count does not follow losses");

  a_overflow_irq :
  assert property ((losses != '0) || (labeler_lost != '0) |=> irq_status[1])
  else $error("usk_error_log: loss without overflow interrupt");

  a_entry_irq :
  assert property (pushes != '0 |=> irq_status[0])
  else $error("usk_error_log: entry without entry interrupt");

  a_irq_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !irq_err)
  else $error("usk_error_log: interrupt high in reset");

  // ===========================================================================
  // Entry order
  // ===========================================================================
  // Entries of one cycle are taken in source order, so a shadow queue fed the
  // same way must agree with the head at every cycle.
  usk_err_t expected[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (head_valid) begin
        a_head :
        assert (expected.size() != 0 && head === expected[0])
        else $error("usk_error_log: head out of order or never logged");
      end
      if (popped && expected.size() != 0) void'(expected.pop_front());
      for (int i = 0; i < LOG_SOURCES; i++) begin
        if (accept[i]) expected.push_back(event_err[i]);
      end
    end
  end

endmodule
