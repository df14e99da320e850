// =============================================================================
// usk_labeler_chk.sv : labeler handshake, rank and allocation checks
// =============================================================================

module usk_labeler_chk
  import usk_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    // Run stream and feature operations
    input logic                            runs_valid,
    input logic                            runs_ready,
    input usk_runbeat_t                    runs_data,
    input logic                            featop_valid,
    input logic                            featop_ready,
    input usk_featop_t                     featop_data,
    // Merge decisions with both ranks, two per clock
    input logic         [1:0]              merge_valid,
    input logic         [1:0][LABEL_W-1:0] merge_source,
    input logic         [1:0][LABEL_W-1:0] merge_target,
    input logic         [1:0][ RANK_W-1:0] merge_target_rank,
    input logic         [1:0][ RANK_W-1:0] merge_source_rank,
    // Allocation, completion and merged-away labels
    input logic         [1:0]              alloc_take,
    input logic         [1:0][LABEL_W-1:0] alloc_label,
    input logic         [1:0]              close_valid,
    input logic         [1:0][LABEL_W-1:0] close_label,
    input logic         [1:0]              loser_valid,
    input logic         [1:0][LABEL_W-1:0] loser_label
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
  // Allocation
  // ===========================================================================
  // A label is live from allocation until it is closed or merged away
  logic [LABELS-1:0] live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_take[lane]) live[alloc_label[lane]] <= 1'b1;
        if (close_valid[lane]) live[close_label[lane]] <= 1'b0;
        if (loser_valid[lane]) live[loser_label[lane]] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Label order
  // ===========================================================================
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_merge_rank :
    assert property (merge_valid[lane] |->
                     (merge_target_rank[lane] < merge_source_rank[lane]) &&
                     (merge_source[lane] != merge_target[lane]) &&
                     (merge_source[lane] != NO_LABEL) && (merge_target[lane] != NO_LABEL))
    else fail("usk_labeler: merge does not keep the lower-ranked root");

    a_alloc_free :
    assert property (alloc_take[lane] |-> (alloc_label[lane] != NO_LABEL) &&
                     !live[alloc_label[lane]])
    else fail("usk_labeler: label allocated while live");

    a_close_live :
    assert property (close_valid[lane] |-> live[close_label[lane]])
    else fail("usk_labeler: close of a label that is not live");

    a_loser_live :
    assert property (loser_valid[lane] |-> live[loser_label[lane]])
    else fail("usk_labeler: merged-away label is not live");
  end

  // The two merges of a clock link distinct roots and never chain, because
  // the link lookups replay them in parallel
  a_merge_star :
  assert property (merge_valid[0] && merge_valid[1] |->
                   (merge_source[0] != merge_source[1]) &&
                   (merge_source[0] != merge_target[1]) && (merge_source[1] != merge_target[0]))
  else fail("usk_labeler: merges of one clock chain");

  a_merge_order :
  assert property (merge_valid[1] |-> merge_valid[0])
  else fail("usk_labeler: second merge lane used alone");

  a_alloc_pair :
  assert property (alloc_take[0] && alloc_take[1] |-> alloc_label[0] != alloc_label[1])
  else fail("usk_labeler: one label allocated twice in a clock");

endmodule
