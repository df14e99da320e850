// =============================================================================
// usk_equiv_table_chk.sv : table rank, flatten and free list checks
// =============================================================================

module usk_equiv_table_chk
  import usk_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    // Flatten writes
    input logic               flat_we,
    input logic [LABEL_W-1:0] flat_waddr,
    input logic [LABEL_W-1:0] flat_wparent,
    input logic [ RANK_W-1:0] flat_wrank,
    input logic [ RANK_W-1:0] flat_entry_rank,
    input logic               flat_root_merged,
    input logic               flat_start,
    input logic               flat_read,
    input logic               root_req,
    input logic               flat_stored,
    // Free list traffic
    input logic               release_valid,
    input logic [LABEL_W-1:0] release_label,
    input logic               done_valid,
    input logic               done_ready,
    input logic [LABEL_W-1:0] done_label,
    input logic               alloc_valid,
    input logic               alloc_take,
    input logic [LABEL_W-1:0] alloc_label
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
  // Table contents
  // ===========================================================================
  // A flattened entry names a root of the row, whose rank is at most the rank
  // of the target first written for the label
  a_flat_root :
  assert property (flat_we |-> !flat_root_merged && (flat_wrank <= flat_entry_rank) &&
                   (flat_wparent != flat_waddr) && (flat_wparent != NO_LABEL))
  else fail("usk_equiv_table: flattened entry is not a lower-ranked root");

  a_root_port :
  assert property (!(flat_read && root_req))
  else fail("usk_equiv_table: root lookup in a cycle the flatten reads the root array");

  // ===========================================================================
  // Free lists
  // ===========================================================================
  a_done_held :
  assert property (done_valid && !done_ready |=> done_valid && $stable(done_label))
  else fail("usk_equiv_table: returned label changed before ready");

  a_alloc_nonzero :
  assert property (alloc_valid |-> alloc_label != NO_LABEL)
  else fail("usk_equiv_table: label 0 offered for allocation");

  // Every label is either free or handed out, never both
  logic [LABELS-1:0] handed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed <= '0;
    end else begin
      if (alloc_take) handed[alloc_label] <= 1'b1;
      if (release_valid) handed[release_label] <= 1'b0;
      if (done_valid && done_ready) handed[done_label] <= 1'b0;
    end
  end

  a_alloc_once :
  assert property (alloc_take |-> !handed[alloc_label])
  else fail("usk_equiv_table: label allocated twice");

  a_release_handed :
  assert property (release_valid |-> handed[release_label])
  else fail("usk_equiv_table: merged label released while free");

  a_done_handed :
  assert property (done_valid && done_ready |-> handed[done_label])
  else fail("usk_equiv_table: completed label returned while free");

  // A source named in its own row's run list is looked up during the next
  // row, so it stays out of the free lists until the next flatten starts
  logic [LABELS-1:0] referenced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      referenced <= '0;
    end else if (flat_start) begin
      referenced <= '0;
    end else if (flat_we && flat_stored) begin
      referenced[flat_waddr] <= 1'b1;
    end
  end

  a_release_unreferenced :
  assert property (release_valid |-> !referenced[release_label])
  else fail("usk_equiv_table: label released while the run list still names it");

  a_release_distinct :
  assert property (release_valid && done_valid && done_ready |-> release_label != done_label)
  else fail("usk_equiv_table: one label returned twice in a cycle");

endmodule
