// =============================================================================
// usk_classifier_chk.sv : classifier handshake and register assertions
// =============================================================================

module usk_classifier_chk
  import usk_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           in_valid,
    input logic           in_ready,
    input usk_gray_beat_t in_data,
    input logic           out_valid,
    input logic           out_ready,
    input usk_beat_t      out_data,
    input logic           csr_req,
    input logic           csr_ack,
    input logic           side_valid,
    input usk_beat_t      beat_side
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  localparam int unsigned ACK_LIMIT = 14;

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  in_hold :
  assert property (@(posedge clk) in_valid && !in_ready |=> in_valid && $stable(in_data));

  out_hold :
  assert property (@(posedge clk) out_valid && !out_ready |=> out_valid && $stable(out_data));

  reset_closed :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !in_ready);

  // ===========================================================================
  // Side register
  // ===========================================================================
  side_held :
  assert property (@(posedge clk) side_valid |=> !side_valid || $stable(beat_side));

  // ===========================================================================
  // Register access
  // ===========================================================================
  ack_on_request :
  assert property (@(posedge clk) csr_ack |-> csr_req);

  ack_single :
  assert property (@(posedge clk) csr_ack |=> !csr_ack);

  // PREADY follows the ack by a cycle, which leaves 14 of the 16 cycles that
  // a LUT_DATA write may take. A new request may follow an ack at once.
  ack_bound :
  assert property (@(posedge clk) csr_req && (!$past(
      csr_req
  ) || $past(
      csr_ack
  )) |-> ##[1:ACK_LIMIT] csr_ack);

  // ===========================================================================
  // Foreground
  // ===========================================================================
  fg_in_frame :
  assert property (@(posedge clk) out_valid |-> (out_data.fg & ~out_data.in_frame) == '0);

  flush_empty :
  assert property (@(posedge clk) out_valid && out_data.flush |-> out_data.fg == '0);

endmodule
