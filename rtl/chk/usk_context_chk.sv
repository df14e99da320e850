// =============================================================================
// usk_context_chk.sv : slot allocation and register bus assertions
// =============================================================================

module usk_context_chk
  import usk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   commit_req,
    input logic                   commit_ack,
    input logic      [SLOT_W-1:0] commit_slot,
    input usk_slot_t [ SLOTS-1:0] info,
    input logic                   release_valid,
    input logic      [SLOT_W-1:0] release_slot,
    input logic                   csr_req,
    input logic                   csr_ack
);

  // ===========================================================================
  // Slots
  // ===========================================================================
  a_slot_free_at_ack :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ack |-> !info[commit_slot].busy);

  a_slot_busy_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ack |=> info[$past(
      commit_slot
  )].busy);

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ack |-> commit_req);

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ack |=> !commit_ack);

  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> info[release_slot].busy);

  // ===========================================================================
  // Register bus
  // ===========================================================================
  a_csr_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ack |-> csr_req);

  a_csr_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ack |=> !csr_ack);

endmodule
