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

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Slots
  // ===========================================================================
  a_slot_free_at_ack :
  assert property (@(posedge clk) commit_ack |-> !info[commit_slot].busy);

  a_slot_busy_after_ack :
  assert property (@(posedge clk) commit_ack |=> info[$past(commit_slot)].busy);

  a_ack_needs_req :
  assert property (@(posedge clk) commit_ack |-> commit_req);

  a_ack_pulse :
  assert property (@(posedge clk) commit_ack |=> !commit_ack);

  a_release_busy :
  assert property (@(posedge clk) release_valid |-> info[release_slot].busy);

  // Frame size as taken
  for (genvar s = 0; s < SLOTS; s++) begin : g_size
    a_slot_width :
    assert property (@(posedge clk) info[s].busy |->
        info[s].ctx.width != '0 && info[s].ctx.width <= DIM_W'(MAX_WIDTH));

    a_slot_height :
    assert property (@(posedge clk) info[s].busy |->
        info[s].ctx.height != '0 && info[s].ctx.height <= HEIGHT_W'(MAX_HEIGHT));
  end

  // ===========================================================================
  // Register bus
  // ===========================================================================
  a_csr_ack_needs_req :
  assert property (@(posedge clk) csr_ack |-> csr_req);

  a_csr_ack_pulse :
  assert property (@(posedge clk) csr_ack |=> !csr_ack);

endmodule
