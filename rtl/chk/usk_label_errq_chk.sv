// =============================================================================
// usk_label_errq_chk.sv : labeler error queue occupancy and loss checks
// =============================================================================

module usk_label_errq_chk
  import usk_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                exhaust,
    input logic                                arrive,
    input logic          [     ECC_LOST_W-1:0] arrival_total,
    input logic                                push,
    input logic                                pop,
    input logic                                drain,
    input logic          [$clog2(DEPTH+1)-1:0] level,
    input logic          [     ECC_LOST_W-1:0] lost,
    input logic                                err_valid,
    input usk_err_code_e                       err_code
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  // ===========================================================================
  // Errors held
  // ===========================================================================
  // Every error taken in must leave as one entry, so the count of errors held
  // is empty exactly when the queue is.
  logic [31:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + (push ? 32'(arrival_total) : 32'd0) - 32'(drain);
    end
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
  // Occupancy and losses
  // ===========================================================================
  a_depth :
  assert property (level <= LEVEL_W'(DEPTH))
  else $error("usk_label_errq: level past depth");

  a_held :
  assert property ((held == '0) == (level == '0))
  else $error("usk_label_errq: errors held disagree with the level");

  a_loss_only_when_full :
  assert property (arrive && !push |-> level == LEVEL_W'(DEPTH) && !pop)
  else $error("usk_label_errq: errors lost with room left");

  a_lost_count :
  assert property (##1 lost == ($past(arrive && !push) ? $past(arrival_total) : '0))
  else $error("usk_label_errq: lost count does not follow the losses");

  // ===========================================================================
  // Log port
  // ===========================================================================
  a_exhaust_first :
  assert property (exhaust |=> err_valid && err_code == ERR_EXHAUSTED)
  else $error("usk_label_errq: exhaustion not logged at once");

  a_drain_entry :
  assert property (drain |=> err_valid &&
      (err_code == ERR_ECC_DOUBLE || err_code == ERR_WATCH_FULL))
  else $error("usk_label_errq: queued error not logged");

  a_entry_source :
  assert property (err_valid |-> $past(exhaust || drain))
  else $error("usk_label_errq: entry without a source");

endmodule
