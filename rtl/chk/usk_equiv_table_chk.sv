// =============================================================================
// usk_equiv_table_chk.sv : table rank, flatten and free list checks
// =============================================================================

module usk_equiv_table_chk
  import usk_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    // Flatten writes, two per clock
    input logic [           1:0]              flat_we,
    input logic [           1:0][LABEL_W-1:0] flat_waddr,
    input logic [           1:0][LABEL_W-1:0] flat_wparent,
    input logic [           1:0][ RANK_W-1:0] flat_wrank,
    input logic [           1:0][ RANK_W-1:0] flat_entry_rank,
    input logic [           1:0]              flat_root_merged,
    input logic                               flat_start,
    input logic [           1:0]              flat_stored,
    // Merges and the queues' hold
    input logic [           1:0]              merge_valid,
    input logic                               merge_hold,
    // Link reads left out, and the merged bits their answers find
    input logic [           1:0]              link_req,
    input logic [           1:0]              link_read,
    input logic [           1:0]              link_merged,
    // First-level answers and the merged bits of the previous row
    input logic [           1:0]              root_asked,
    input logic [           1:0]              root_merged,
    input logic [           1:0][LABEL_W-1:0] root_parent,
    input logic [           1:0]              root_poison,
    input logic [           1:0]              root_wait,
    input logic [    LABELS-1:0]              merged_prev,
    // Free list traffic
    input logic [           1:0]              release_valid,
    input logic [           1:0][LABEL_W-1:0] release_label,
    input logic [DONE_LANES-1:0]              done_valid,
    input logic                               done_ready,
    input logic [DONE_LANES-1:0][LABEL_W-1:0] done_label,
    input logic [           4:0]              alloc_count,
    input logic [           3:0][LABEL_W-1:0] alloc_label,
    input logic [           1:0]              alloc_take
);

  int failures = 0;

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  default clocking @(posedge clk);
  endclocking
  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Label states
  // ===========================================================================
  // Every label is either free or handed out, never both. A source named in
  // its own row's run list is looked up during the next row, so it stays out
  // of the free lists until the next flatten starts.
  logic [LABELS-1:0] handed;
  logic [LABELS-1:0] referenced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (alloc_take > 2'(index)) handed[alloc_label[index]] <= 1'b1;
        if (release_valid[index]) handed[release_label[index]] <= 1'b0;
      end
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (done_valid[lane] && done_ready) handed[done_label[lane]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      referenced <= '0;
    end else if (flat_start) begin
      referenced <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (flat_we[lane] && flat_stored[lane]) referenced[flat_waddr[lane]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Table contents
  // ===========================================================================
  // A flattened entry names a root of the row, whose rank is at most the rank
  // of the target first written for the label, so after the flatten every
  // label of the row reaches its root in one step
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_flat_root :
    assert property (flat_we[lane] |-> !flat_root_merged[lane] &&
                     (flat_wrank[lane] <= flat_entry_rank[lane]) &&
                     (flat_wparent[lane] != flat_waddr[lane]) &&
                     (flat_wparent[lane] != NO_LABEL))
    else fail("usk_equiv_table: flattened entry is not a lower-ranked root");

    a_release_handed :
    assert property (release_valid[lane] |-> handed[release_label[lane]])
    else fail("usk_equiv_table: merged label released while free");

    a_release_unreferenced :
    assert property (release_valid[lane] |-> !referenced[release_label[lane]])
    else fail("usk_equiv_table: label released while the run list still names it");

    for (genvar done_lane = 0; done_lane < DONE_LANES; done_lane++) begin : g_done
      a_release_distinct :
      assert property (release_valid[lane] && done_valid[done_lane] && done_ready |->
                       release_label[lane] != done_label[done_lane])
      else fail("usk_equiv_table: one label returned twice in a cycle");
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================
  // A link read is left out only for a label that its answer shows unmerged.
  // Every first-level answer that neither waits nor is poisoned names a root
  // of the previous row, whether it came from the link entry, the root array
  // or the answer cache.
  logic [1:0] root_answered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_answered <= '0;
    end else begin
      root_answered <= root_asked;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lookup
    a_link_skip :
    assert property (link_req[lane] && !link_read[lane] |=> !link_merged[lane])
    else fail("usk_equiv_table: link read left out for a merged label");

    a_root_is_root :
    assert property (root_answered[lane] && root_merged[lane] && !root_wait[lane] &&
                     !root_poison[lane] |-> !merged_prev[root_parent[lane]])
    else fail("usk_equiv_table: first-level answer is not a root");
  end

  // Merges may follow a rising merge_hold for two cycles only
  a_merge_hold :
  assert property (merge_hold && $past(merge_hold) && $past(merge_hold, 2) |-> merge_valid == '0)
  else fail("usk_equiv_table: merge presented while the queues hold");

  a_flat_pair :
  assert property (flat_we[0] && flat_we[1] |-> flat_waddr[0] != flat_waddr[1])
  else fail("usk_equiv_table: both flatten lanes write one entry");

  // ===========================================================================
  // Free lists
  // ===========================================================================
  // Each lane is a returned root of its own, and both are taken at once
  for (genvar lane = 0; lane < DONE_LANES; lane++) begin : g_done
    logic [LABEL_W-1:0] label;

    assign label = done_label[lane];

    a_done_held :
    assert property (done_valid[lane] && !done_ready |=> done_valid[lane] && $stable(label))
    else fail("usk_equiv_table: returned label changed before ready");

    a_done_handed :
    assert property (done_valid[lane] && done_ready |-> handed[label])
    else fail("usk_equiv_table: completed label returned while free");
  end

  a_done_pair :
  assert property (done_valid == '1 |-> done_label[0] != done_label[1])
  else fail("usk_equiv_table: one label returned in both lanes");

  a_take_offered :
  assert property (alloc_take != 2'd0 |-> alloc_count >= 5'(alloc_take) && alloc_take != 2'd3)
  else fail("usk_equiv_table: more labels taken than offered");

  for (genvar index = 0; index < 2; index++) begin : g_take
    a_alloc_nonzero :
    assert property (alloc_take > 2'(index) |-> alloc_label[index] != NO_LABEL)
    else fail("usk_equiv_table: label 0 handed out");

    a_alloc_once :
    assert property (alloc_take > 2'(index) |-> !handed[alloc_label[index]])
    else fail("usk_equiv_table: label allocated twice");
  end

endmodule
