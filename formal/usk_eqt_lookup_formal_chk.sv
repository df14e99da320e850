// =============================================================================
// usk_eqt_lookup_formal_chk.sv : root lookups, twin of the table proof
// =============================================================================

module usk_eqt_lookup_formal_chk
  import usk_pkg::*;
#(
    parameter int unsigned WORD_W  = 2 * secded_code_w(LABEL_W + RANK_W),
    parameter int unsigned DATA_W  = LABEL_W + RANK_W,
    parameter int unsigned BANKS   = 8,
    parameter int unsigned QUEUE   = 16,
    parameter int unsigned HOLD_AT = 8,
    parameter int unsigned COUNT_W = $clog2(QUEUE + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    // Reference state of the link and root twins
    input logic [LABELS-1:0]              live,
    input logic [LABELS-1:0][ RANK_W-1:0] rank,
    input logic [LABELS-1:0][LABEL_W-1:0] snap_root,
    input logic [LABELS-1:0][LABEL_W-1:0] root_of,
    input logic [LABELS-1:0]              stored_prev,
    input logic [LABELS-1:0]              born_cur,
    input logic [LABELS-1:0]              root_at_start,
    input logic                           lookups_open,
    input logic [LABELS-1:0]              link_written,
    input logic [LABELS-1:0][ WORD_W-1:0] link_word,
    input logic [LABELS-1:0]              root_written,
    input logic [LABELS-1:0][ WORD_W-1:0] root_word,
    // Merges and merged bits
    input logic [       1:0]              merge_valid,
    input logic [       1:0][LABEL_W-1:0] merge_source,
    input logic [       1:0][LABEL_W-1:0] merge_target,
    input logic                           merge_hold,
    input logic [LABELS-1:0]              merged_cur,
    input logic [LABELS-1:0]              merged_prev,
    input logic [LABELS-1:0]              flat_written,
    // Root lookups
    input logic [       1:0]              root_req,
    input logic [       1:0][LABEL_W-1:0] root_label,
    // Lookup link copies, one per lane
    input logic [ BANKS-1:0][COUNT_W-1:0] queue_count0,
    input logic [ BANKS-1:0][COUNT_W-1:0] queue_count1,
    input logic [       1:0]              copy_hold,
    input logic [       1:0]              copy_re,
    input logic [       1:0][LABEL_W-1:0] copy_raddr,
    input logic [       1:0][ WORD_W-1:0] copy_rdata,
    // Answer cache
    input logic [       1:0]              cache_valid,
    input logic [       1:0][LABEL_W-1:0] cache_label,
    input logic [       1:0]              cache_merged,
    input logic [       1:0][LABEL_W-1:0] cache_parent,
    input logic [       1:0][ RANK_W-1:0] cache_rank,
    input logic [       1:0]              cache_poison
);

  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Label facts
  // ===========================================================================
  function automatic logic [LABEL_W-1:0] word_parent(input logic [WORD_W-1:0] word);
    return word[DATA_W-1-:LABEL_W];
  endfunction

  function automatic logic [RANK_W-1:0] word_rank(input logic [WORD_W-1:0] word);
    return word[RANK_W-1:0];
  endfunction

  function automatic logic stored(input logic [LABEL_W-1:0] label);
    return lookups_open && live[label] && stored_prev[label];
  endfunction

  // A stored label of the row before and its root as of the swap
  function automatic logic label_sound(input logic [LABEL_W-1:0] label);
    logic [LABEL_W-1:0] snap;
    logic [LABEL_W-1:0] parent;
    logic [LABEL_W-1:0] written_parent;
    snap           = snap_root[label];
    parent         = word_parent(link_word[label]);
    written_parent = word_parent(root_word[label]);
    if (!merged_prev[label]) return snap == label;
    return snap_root[snap] == snap && root_of[snap] == root_of[label] && live[snap] &&
        rank[snap] < rank[label] && snap != label && root_of[label] != label &&
        link_written[label] && snap_root[parent] == snap &&
        (merged_prev[parent] || (parent == snap && word_rank(
        link_word[label]
    ) == rank[snap])) &&
        (!flat_written[label] || (root_written[label] && written_parent == snap && word_rank(
        root_word[label]
    ) == rank[snap]));
  endfunction

  function automatic logic start_sound(input logic [LABEL_W-1:0] label);
    return !live[label] || !(born_cur[label] || root_at_start[label]) || merged_cur[label] ||
        root_of[label] == label;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  // The proof states the label facts for the watched label in every cycle.
  // Here they are checked at the labels that each merge and each root
  // lookup names, and the cache in every cycle.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    h_lookup_start :
    assert property (merge_valid[lane] |-> start_sound(
        merge_source[lane]
    ) && start_sound(
        merge_target[lane]
    ))
    else $error("usk_eqt_lookup: root of a row's start was merged without its bit");

    h_lookup_cur :
    assert property (merge_valid[lane] |=> merged_cur[$past(
        merge_target[lane]
    )] || root_of[$past(
        merge_target[lane]
    )] == $past(
        merge_target[lane]
    ))
    else $error("usk_eqt_lookup: link of a merged label names a label that left its root");

    h_lookup_snap :
    assert property (root_req[lane] && stored(root_label[lane]) |-> label_sound(root_label[lane]))
    else $error("usk_eqt_lookup: stored label lost its link or root as of the swap");

    for (genvar way = 0; way < 2; way++) begin : g_way
      logic [LABEL_W-1:0] label;

      assign label = cache_label[way];

      h_lookup_cache :
      assert property (cache_valid[way] && stored(
          label
      ) |-> cache_merged[way] == merged_prev[label] &&
          (cache_merged[way] || snap_root[label] == label) &&
          (!cache_merged[way] || cache_poison[way] ||
           (cache_parent[way] == snap_root[label] && cache_rank[way] == rank[cache_parent[way]] &&
            rank[cache_parent[way]] < rank[label])))
      else $error("usk_eqt_lookup: cached root answer is not the root as of the swap");
    end
  end

  // Merges go on for three cycles after a bank passes the hold level
  logic [1:0] hold_q;
  logic [5:0] merge_budget;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      hold_q <= {hold_q[0], merge_hold};
    end
  end

  assign merge_budget = 6'd2 * (6'(!(merge_hold && hold_q == 2'b11)) +
                                6'(!(merge_hold && hold_q[0])) + 6'(!merge_hold));

  logic [1:0][BANKS-1:0][COUNT_W-1:0] queue_count;

  assign queue_count = {queue_count1, queue_count0};

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic [ BANKS-1:0] over;
    logic              read_q;
    logic [WORD_W-1:0] expect_q;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign over[bank] = queue_count[copy][bank] > COUNT_W'(HOLD_AT);

      h_lookup_queue :
      assert property (6'(queue_count[copy][bank]) <= 6'(QUEUE) &&
                       (!over[bank] || 6'(queue_count[copy][bank]) + merge_budget <= 6'(QUEUE)))
      else $error("usk_eqt_lookup: write queue without room for the merges still due");
    end

    h_lookup_hold :
    assert property (copy_hold[copy] == |over)
    else $error("usk_eqt_lookup: copy hold does not match its queues");

    always_ff @(posedge clk) begin
      read_q   <= rst_n && copy_re[copy] && link_written[copy_raddr[copy]];
      expect_q <= link_word[copy_raddr[copy]];
    end

    h_lookup_read :
    assert property (read_q |-> copy_rdata[copy] == expect_q)
    else $error("usk_eqt_lookup: lookup link copy read does not return the last link written");
  end

endmodule
