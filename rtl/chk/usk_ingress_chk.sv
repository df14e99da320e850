// =============================================================================
// usk_ingress_chk.sv : ingress stream and buffer assertions
// =============================================================================

module usk_ingress_chk
  import usk_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic      [CAMERAS-1:0] cam_tready,
    input logic                    out_valid,
    input logic                    out_ready,
    input usk_beat_t               out_data,
    input logic                    elastic_push,
    input logic                    elastic_ready,
    input logic                    commit_req,
    input logic      [  CAM_W-1:0] commit_cam,
    input logic                    commit_ack
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_tready_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> cam_tready == '0);

  // ===========================================================================
  // Output stream
  // ===========================================================================
  a_out_hold :
  assert property (@(posedge clk) out_valid && !out_ready |=> out_valid);

  a_out_stable :
  assert property (@(posedge clk) out_valid && !out_ready |=> $stable(out_data));

  a_out_first_beat :
  assert property (@(posedge clk) out_valid |-> out_data.first_beat == (out_data.beat == '0));

  a_flush_empty :
  assert property (@(posedge clk) out_valid && out_data.flush |-> out_data.in_frame == '0);

  // ===========================================================================
  // Buffers
  // ===========================================================================
  a_elastic_no_overflow :
  assert property (@(posedge clk) elastic_push |-> elastic_ready);

  // ===========================================================================
  // Commit request
  // ===========================================================================
  a_commit_hold :
  assert property (@(posedge clk) commit_req && !commit_ack |=> commit_req && $stable(commit_cam));

  a_commit_drop :
  assert property (@(posedge clk) commit_ack |=> !commit_req);

endmodule
