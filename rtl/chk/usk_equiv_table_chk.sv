// =============================================================================
// usk_equiv_table_chk.sv : table rank, flatten and free list checks
// =============================================================================

module usk_equiv_table_chk
  import usk_pkg::*;
#(
    parameter int unsigned LISTS        = 8,
    parameter int unsigned ENTRY_W      = LABEL_W - $clog2(LISTS),
    parameter int unsigned RETURN_DEPTH = 8
) (
    input logic                                 clk,
    input logic                                 rst_n,
    // Flatten writes, two per clock
    input logic [             1:0]              flat_we,
    input logic [             1:0][LABEL_W-1:0] flat_waddr,
    input logic [             1:0][LABEL_W-1:0] flat_wparent,
    input logic [             1:0][ RANK_W-1:0] flat_wrank,
    input logic [             1:0][ RANK_W-1:0] flat_entry_rank,
    input logic [             1:0]              flat_root_merged,
    input logic                                 flat_start,
    input logic [             1:0]              flat_stored,
    // Merges and the queues' hold
    input logic [             1:0]              merge_valid,
    input logic                                 merge_hold,
    // Link reads left out, and the merged bits their answers find
    input logic [             1:0]              link_req,
    input logic [             1:0]              link_read,
    input logic [             1:0]              link_merged,
    // First-level answers and the merged bits of the previous row
    input logic [             1:0]              root_asked,
    input logic [             1:0]              root_merged,
    input logic [             1:0][LABEL_W-1:0] root_parent,
    input logic [             1:0]              root_poison,
    input logic [             1:0]              root_wait,
    input logic [      LABELS-1:0]              merged_prev,
    // Free list traffic
    input logic [             1:0]              release_valid,
    input logic [             1:0][LABEL_W-1:0] release_label,
    input logic [  DONE_LANES-1:0]              done_valid,
    input logic                                 done_ready,
    input logic [  DONE_LANES-1:0][LABEL_W-1:0] done_label,
    input logic [             4:0]              alloc_count,
    input logic [             3:0][LABEL_W-1:0] alloc_label,
    input logic [             1:0]              alloc_take,
    // List writes and the queue heads that leave for them
    input logic [             1:0]              release_pop,
    input logic [             1:0][LABEL_W-1:0] release_head,
    input logic [RETURN_DEPTH-1:0]              returned_valid,
    input logic [RETURN_DEPTH-1:0]              returned_leave,
    input logic [RETURN_DEPTH-1:0][LABEL_W-1:0] returned_label,
    input logic [       LISTS-1:0]              push,
    input logic [       LISTS-1:0][ENTRY_W-1:0] push_entry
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

  // ===========================================================================
  // List writes
  // ===========================================================================
  // Every label that leaves the release or return queue is written to the
  // list named by its low bits, and no list takes two words in one clock
  localparam int unsigned LIST_SEL_W = $clog2(LISTS);
  localparam int unsigned WRITERS = 2 + RETURN_DEPTH;

  logic [WRITERS-1:0]              source_valid;
  logic [WRITERS-1:0][LABEL_W-1:0] source_label;
  logic [  LISTS-1:0][        1:0] writers;
  logic                            list_shared;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      source_valid[index] = release_pop > 2'(index);
      source_label[index] = release_head[index];
    end
    for (int index = 0; index < RETURN_DEPTH; index++) begin
      source_valid[2+index] = returned_leave[index];
      source_label[2+index] = returned_label[index];
    end

    writers = '0;
    for (int source = 0; source < WRITERS; source++) begin
      if (source_valid[source] && writers[source_label[source][LIST_SEL_W-1:0]] != 2'd2) begin
        writers[source_label[source][LIST_SEL_W-1:0]] += 2'd1;
      end
    end
  end

  for (genvar source = 0; source < WRITERS; source++) begin : g_source
    logic [LIST_SEL_W-1:0] list;

    assign list = source_label[source][LIST_SEL_W-1:0];

    // verilog_format: off
    a_list_push :
    assert property (source_valid[source] |->
                     push[list] && push_entry[list] == source_label[source][LABEL_W-1:LIST_SEL_W])
    else fail($sformatf("usk_equiv_table: label %0d left its queue but list %0d took %0d",
                        $sampled(source_label[source]), $sampled(list),
                        $sampled({push_entry[list], list})));
    // verilog_format: on
  end

  for (genvar index = 0; index < RETURN_DEPTH; index++) begin : g_returned
    a_returned_leave :
    assert property (returned_leave[index] |-> returned_valid[index])
    else fail("usk_equiv_table: empty return queue place left for a list");
  end

  for (genvar list = 0; list < LISTS; list++) begin : g_list_write
    a_list_writer :
    assert property (push[list] |-> writers[list] != 2'd0)
    else fail($sformatf("usk_equiv_table: list %0d written with no source", list));

    a_list_one_source :
    assert property (writers[list] <= 2'd1)
    else fail($sformatf("usk_equiv_table: list %0d written by two sources in a clock", list));
  end

  // Two returned roots of one list wait in the queue together
  always_comb begin
    list_shared = 1'b0;
    for (int first = 0; first < RETURN_DEPTH; first++) begin
      for (int second = first + 1; second < RETURN_DEPTH; second++) begin
        if (returned_valid[first] && returned_valid[second] &&
            returned_label[first][LIST_SEL_W-1:0] == returned_label[second][LIST_SEL_W-1:0]) begin
          list_shared = 1'b1;
        end
      end
    end
  end

  c_return_same_list :
  cover property (list_shared);

endmodule
