// =============================================================================
// usk_label_formal_chk.sv : labeling, label recycling and pixel-count checks
// =============================================================================

module usk_label_formal_chk
  import usk_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      beat_take,
    input usk_beat_t                                 beat_data,
    // Two allocations, merges and releases per clock
    input logic        [           1:0]              alloc_take,
    input logic        [           1:0][LABEL_W-1:0] alloc_label,
    input logic        [           1:0][ RANK_W-1:0] alloc_rank,
    input logic        [           1:0]              merge_valid,
    input logic        [           1:0][LABEL_W-1:0] merge_source,
    input logic        [           1:0][LABEL_W-1:0] merge_target,
    input logic        [           1:0][ RANK_W-1:0] merge_rank,
    input logic        [           1:0]              merge_stored,
    input logic                                      swap,
    input logic                                      row_done,
    input logic                                      merge_hold,
    // Lookups and their answers
    input logic        [           1:0]              root_req,
    input logic        [           1:0][LABEL_W-1:0] root_label,
    input logic        [           1:0]              root_merged,
    input logic        [           1:0][LABEL_W-1:0] root_parent,
    input logic        [           1:0][ RANK_W-1:0] root_rank,
    input logic        [           1:0]              root_poison,
    input logic        [           1:0]              root_wait,
    input logic        [           1:0]              link_req,
    input logic        [           1:0][LABEL_W-1:0] link_label,
    input logic        [           1:0]              link_merged,
    input logic        [           1:0][LABEL_W-1:0] link_parent,
    input logic        [           1:0][ RANK_W-1:0] link_rank,
    input logic        [           1:0]              link_poison,
    // Flattened merges towards the feature store
    input logic        [           1:0]              flat_valid,
    input logic                                      flat_ready,
    input logic        [           1:0][LABEL_W-1:0] flat_winner,
    input logic        [           1:0][LABEL_W-1:0] flat_loser,
    input logic        [           1:0]              flat_poison,
    // Root array writes of the flatten
    input logic        [           1:0]              table_write,
    input logic        [           1:0][LABEL_W-1:0] table_waddr,
    input logic        [           1:0][LABEL_W-1:0] table_wparent,
    input logic        [           1:0][ RANK_W-1:0] table_wrank,
    input logic        [           1:0]              release_valid,
    input logic        [           1:0][LABEL_W-1:0] release_label,
    input logic        [DONE_LANES-1:0]              free_valid,
    input logic        [DONE_LANES-1:0][LABEL_W-1:0] free_label,
    input logic                                      featop_take,
    input usk_featop_t                               featop_data
);

  localparam int unsigned SUM_W = F_AREA_W;

  logic [        LABELS-1:0]              live;
  logic [        LABELS-1:0]              merged;
  logic [        LABELS-1:0]              closed;
  logic [        LABELS-1:0][ RANK_W-1:0] rank;
  logic [        LABELS-1:0][LABEL_W-1:0] snap_root;
  logic [        LABELS-1:0][LABEL_W-1:0] root_of;
  logic [        LABELS-1:0]              root_ok;
  logic [        LABELS-1:0]              link_ok;
  logic [               1:0]              root_asked;
  logic [               1:0][LABEL_W-1:0] root_asked_label;
  logic [               1:0][LABEL_W-1:0] root_asked_root;
  logic [               1:0]              link_asked;
  logic [               1:0][LABEL_W-1:0] link_asked_label;
  logic [        LABELS-1:0]              open;
  logic [        LABELS-1:0]              open_added;
  logic [FEAT_MERGE_LANES:0][ LABELS-1:0] open_merged;
  logic [        LABELS-1:0]              open_here;
  logic [         SLOTS-1:0][  SUM_W-1:0] pixels;
  logic [         SLOTS-1:0][  SUM_W-1:0] areas_next;
  logic [        SLOT_W-1:0]              end_slot;

  // ===========================================================================
  // Reference labels, open components and areas
  // ===========================================================================
  usk_label_track #(
      .SUM_W(SUM_W)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_take       (beat_take),
      .beat_data       (beat_data),
      .alloc_take      (alloc_take),
      .alloc_label     (alloc_label),
      .alloc_rank      (alloc_rank),
      .merge_valid     (merge_valid),
      .merge_source    (merge_source),
      .merge_target    (merge_target),
      .merge_stored    (merge_stored),
      .swap            (swap),
      .row_done        (row_done),
      .root_req        (root_req),
      .root_label      (root_label),
      .link_req        (link_req),
      .link_label      (link_label),
      .release_valid   (release_valid),
      .release_label   (release_label),
      .free_valid      (free_valid),
      .free_label      (free_label),
      .featop_take     (featop_take),
      .featop_data     (featop_data),
      .live            (live),
      .merged          (merged),
      .closed          (closed),
      .rank            (rank),
      .snap_root       (snap_root),
      .root_of         (root_of),
      .root_ok         (root_ok),
      .link_ok         (link_ok),
      .root_asked      (root_asked),
      .root_asked_label(root_asked_label),
      .root_asked_root (root_asked_root),
      .link_asked      (link_asked),
      .link_asked_label(link_asked_label),
      .open            (open),
      .open_added      (open_added),
      .open_merged     (open_merged),
      .open_here       (open_here),
      .pixels          (pixels),
      .areas_next      (areas_next),
      .end_slot        (end_slot)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Table contents
  // ===========================================================================
  // Lookups name labels that the row before stored. Lookups and table
  // entries point to lower-ranked labels. After the flatten a lookup or a
  // root array entry gives the root as of the swap, in one step. A label
  // leaves the table only when no lookup can name it.
  for (genvar lane = 0; lane < 2; lane++) begin : g_table
    logic root_answer;
    logic link_answer;
    logic flat_take;

    assign root_answer = root_asked[lane] && !root_wait[lane] && !root_poison[lane];
    assign link_answer = link_asked[lane] && link_merged[lane] && !link_poison[lane];
    assign flat_take   = flat_valid[lane] && flat_ready && !flat_poison[lane];

    p_root_ok :
    assert property (root_req[lane] |-> root_ok[root_label[lane]])
    else $error("usk_label: root lookup of a label the row before did not store");

    p_link_ok :
    assert property (link_req[lane] |-> link_ok[link_label[lane]])
    else $error("usk_label: link lookup of a label that is not a stored root");

    p_root_step :
    assert property (root_answer && root_merged[lane] |-> root_parent[lane] == root_asked_root[lane])
    else $error("usk_label: root lookup answer is not the root at the flatten");

    p_root_unmerged :
    assert property (root_answer && !root_merged[lane] |->
                     root_asked_root[lane] == root_asked_label[lane])
    else $error("usk_label: root lookup missed a merge of the previous row");

    p_root_rank :
    assert property (root_answer && root_merged[lane] |->
                     root_rank[lane] == rank[root_parent[lane]] &&
                     rank[root_parent[lane]] < rank[root_asked_label[lane]])
    else $error("usk_label: root lookup answer ranks above its label");

    p_link_rank :
    assert property (link_answer |-> link_rank[lane] == rank[link_parent[lane]] &&
                     rank[link_parent[lane]] < rank[link_asked_label[lane]])
    else $error("usk_label: link lookup answer ranks above its label");

    p_flat_rank :
    assert property (flat_take |-> live[flat_winner[lane]] && live[flat_loser[lane]] &&
                     rank[flat_winner[lane]] < rank[flat_loser[lane]])
    else $error("usk_label: flattened merge keeps the higher-ranked label");

    p_table_step :
    assert property (table_write[lane] |->
                     table_wparent[lane] == snap_root[table_waddr[lane]] &&
                     table_wrank[lane] == rank[table_wparent[lane]] &&
                     rank[table_wparent[lane]] < rank[table_waddr[lane]])
    else $error("usk_label: flatten wrote an entry that is not the label's root");

    p_release_unused :
    assert property (release_valid[lane] |->
                     live[release_label[lane]] &&
                     root_of[release_label[lane]] != release_label[lane] &&
                     !root_ok[release_label[lane]] && !link_ok[release_label[lane]])
    else $error("usk_label: label released while a lookup can still name it");
  end

  // Merges stop in the third cycle of merge_hold, and the row ends only
  // after its last merge has reached the log
  p_merge_hold :
  assert property (merge_hold && $past(merge_hold) && $past(merge_hold, 2) |-> merge_valid == '0)
  else $error("usk_label: merge presented in the third cycle of merge_hold");

  p_merge_pair :
  assert property (merge_valid == 2'b11 |->
                   merge_source[1] != merge_source[0] && merge_target[1] != merge_source[0])
  else $error("usk_label: second merge of a cycle names the first one's source");

  p_row_quiet :
  assert property (row_done |-> merge_valid == '0 && $past(merge_valid) == '0)
  else $error("usk_label: row ended with a merge still on its way to the log");

  p_release_pair :
  assert property (release_valid == 2'b11 |-> release_label[0] != release_label[1])
  else $error("usk_label: one label released twice in a cycle");

  p_alloc_pair :
  assert property (alloc_take == 2'b11 |-> alloc_label[0] != alloc_label[1])
  else $error("usk_label: one label allocated twice in a cycle");


  // Allocation and release: a label is handed out only while free and freed
  // once. A root is freed only after its close.
  for (genvar lane = 0; lane < DONE_LANES; lane++) begin : g_free
    logic [LABEL_W-1:0] root;

    assign root = free_label[lane];

    p_free_closed :
    assert property (free_valid[lane] |-> live[root] && !merged[root] && closed[root])
    else $error("usk_label: root freed before its close");
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    p_alloc_free :
    assert property (alloc_take[lane] |-> alloc_label[lane] != NO_LABEL && !live[alloc_label[lane]])
    else $error("usk_label: label allocated while in use");

    p_release_merged :
    assert property (release_valid[lane] |-> live[release_label[lane]] &&
                     merged[release_label[lane]])
    else $error("usk_label: label released that was not merged away");

    // Merges link a root to a lower-ranked root
    p_merge_live :
    assert property (merge_valid[lane] |-> live[merge_source[lane]] && live[merge_target[lane]])
    else $error("usk_label: merge of a free label");

    p_merge_roots :
    assert property (merge_valid[lane] |-> !merged[merge_source[lane]] &&
                     !merged[merge_target[lane]])
    else $error("usk_label: merge of a label that is no longer a root");

    p_merge_distinct :
    assert property (merge_valid[lane] |-> merge_source[lane] != merge_target[lane])
    else $error("usk_label: label merged into itself");

    p_merge_rank :
    assert property (merge_valid[lane] |-> merge_rank[lane] == rank[merge_target[lane]])
    else $error("usk_label: merge carries a wrong target rank");

    p_rank_order :
    assert property (merge_valid[lane] |-> rank[merge_target[lane]] < rank[merge_source[lane]])
    else $error("usk_label: merge links a root to a higher-ranked root");
  end

  // ===========================================================================
  // Operation stream
  // ===========================================================================
  // The stream rules themselves are checked by the usk_feat_rules twin
  for (genvar i = 0; i < FEAT_ADD_LANES; i++) begin : g_add
    p_fresh_rank :
    assert property (featop_take && featop_data.add_valid[i] && featop_data.add[i].fresh |->
                     rank[featop_data.add[i].label] ==
                     {featop_data.add[i].row, featop_data.add[i].x_start})
    else $error("usk_label: fresh label rank is not its first run");
  end

  // At a frame end the run areas and unlabeled pixels add up to the
  // foreground pixels
  p_pixel_sum :
  assert property (featop_take && featop_data.frame_end_valid |->
                   areas_next[end_slot] + SUM_W'(featop_data.frame_end.unlabeled) ==
                   pixels[end_slot])
  else $error("usk_label: run areas differ from the foreground pixels");

endmodule
