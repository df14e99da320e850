// =============================================================================
// usk_context_formal_chk.sv : slot ownership and commit progress checks
// =============================================================================

module usk_context_formal_chk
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
    input logic                   hist_free
);

  // ===========================================================================
  // Reference owners and commit wait
  // ===========================================================================
  logic [SLOTS-1:0] owned;
  logic [SLOTS-1:0] busy;
  logic             free_any;
  logic             waiting;

  usk_context_track u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit_req   (commit_req),
      .commit_ack   (commit_ack),
      .commit_slot  (commit_slot),
      .info         (info),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .hist_free    (hist_free),
      .owned        (owned),
      .busy         (busy),
      .free_any     (free_any),
      .waiting      (waiting)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  p_owned :
  assert property (busy == owned)
  else $error("usk_context: busy slots differ from commits less releases");

  p_exclusive :
  assert property (commit_ack |-> !owned[commit_slot])
  else $error("usk_context: slot allocated twice");

  p_progress :
  assert property (waiting && commit_req && !commit_ack |-> !free_any)
  else $error("usk_context: commit held while a slot was free");

endmodule
