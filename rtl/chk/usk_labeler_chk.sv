// =============================================================================
// usk_labeler_chk.sv : labeler handshake, rank and allocation checks
// =============================================================================

module usk_labeler_chk
  import usk_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // Run stream and feature operations
    input logic                       runs_valid,
    input logic                       runs_ready,
    input usk_runbeat_t               runs_data,
    input logic                       featop_valid,
    input logic                       featop_ready,
    input usk_featop_t                featop_data,
    // Merge decisions with both ranks
    input logic                       merge_valid,
    input logic         [LABEL_W-1:0] merge_source,
    input logic         [LABEL_W-1:0] merge_target,
    input logic         [ RANK_W-1:0] merge_target_rank,
    input logic         [ RANK_W-1:0] merge_source_rank,
    // Allocation, completion and merged-away labels
    input logic                       alloc_take,
    input logic         [LABEL_W-1:0] alloc_label,
    input logic                       close_valid,
    input logic         [LABEL_W-1:0] close_label,
    input logic                       loser_valid,
    input logic         [LABEL_W-1:0] loser_label
);

  int failures = 0;

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_runs_held :
  assert property (runs_valid && !runs_ready |=> runs_valid && $stable(runs_data))
  else fail("usk_labeler: run stream changed before ready");

  a_featop_held :
  assert property (featop_valid && !featop_ready |=> featop_valid && $stable(featop_data))
  else fail("usk_labeler: feature operation changed before ready");

  a_featop_known :
  assert property (featop_valid |-> !$isunknown(
      featop_data.add_valid
  ) && !$isunknown(
      featop_data.merge_valid
  ) && !$isunknown(
      featop_data.close_valid
  ))
  else fail("usk_labeler: unknown feature operation valid bits");

  // ===========================================================================
  // Label order
  // ===========================================================================
  a_merge_rank :
  assert property (merge_valid |-> (merge_target_rank < merge_source_rank) &&
                   (merge_source != merge_target) && (merge_source != NO_LABEL) &&
                   (merge_target != NO_LABEL))
  else fail("usk_labeler: merge does not keep the lower-ranked root");

  // ===========================================================================
  // Allocation
  // ===========================================================================
  // A label is live from allocation until it is closed or merged away
  logic [LABELS-1:0] live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      if (alloc_take) live[alloc_label] <= 1'b1;
      if (close_valid) live[close_label] <= 1'b0;
      if (loser_valid) live[loser_label] <= 1'b0;
    end
  end

  a_alloc_free :
  assert property (alloc_take |-> (alloc_label != NO_LABEL) && !live[alloc_label])
  else fail("usk_labeler: label allocated while live");

  a_close_live :
  assert property (close_valid |-> live[close_label])
  else fail("usk_labeler: close of a label that is not live");

  a_loser_live :
  assert property (loser_valid |-> live[loser_label])
  else fail("usk_labeler: merged-away label is not live");

endmodule
