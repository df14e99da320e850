// =============================================================================
// usk_eqt_link_formal_chk.sv : link copies, twin of the table proof
// =============================================================================

module usk_eqt_link_formal_chk
  import usk_pkg::*;
#(
    parameter int unsigned WORD_W  = 2 * secded_code_w(LABEL_W + RANK_W),
    parameter int unsigned BANKS   = 8,
    parameter int unsigned QUEUE   = 16,
    parameter int unsigned HOLD_AT = 8,
    parameter int unsigned COUNT_W = $clog2(QUEUE + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    // Labels as the labeler takes them
    input logic [           1:0]              alloc_take,
    input logic [           1:0][LABEL_W-1:0] alloc_label,
    input logic [           1:0][ RANK_W-1:0] alloc_rank,
    // Merges and the link words they write
    input logic [           1:0]              merge_valid,
    input logic [           1:0][LABEL_W-1:0] merge_source,
    input logic [           1:0][LABEL_W-1:0] merge_target,
    input logic [           1:0]              merge_stored,
    input logic [           1:0][ WORD_W-1:0] merge_word,
    input logic                               merge_hold,
    input logic                               swap,
    input logic                               row_done,
    input logic [    LABELS-1:0]              merged_cur,
    // Lookups, releases and completions
    input logic [           1:0]              root_req,
    input logic [           1:0][LABEL_W-1:0] root_label,
    input logic [           1:0]              link_req,
    input logic [           1:0][LABEL_W-1:0] link_label,
    input logic [           1:0]              release_valid,
    input logic [           1:0][LABEL_W-1:0] release_label,
    input logic [DONE_LANES-1:0]              free_valid,
    input logic [DONE_LANES-1:0][LABEL_W-1:0] free_label,
    // Link copies of the link lookups, one per lane
    input logic [     BANKS-1:0][COUNT_W-1:0] queue_count0,
    input logic [     BANKS-1:0][COUNT_W-1:0] queue_count1,
    input logic                               copy_hold0,
    input logic                               copy_hold1,
    input logic [           1:0]              stage_valid,
    input logic [           1:0]              stage_read,
    input logic [           1:0]              stage_merged,
    input logic [           1:0][LABEL_W-1:0] stage_label,
    input logic [           1:0][ WORD_W-1:0] copy_rdata
);

  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Reference state
  // ===========================================================================
  logic [        LABELS-1:0]               live;
  logic [        LABELS-1:0][  RANK_W-1:0] rank;
  logic [        LABELS-1:0][ LABEL_W-1:0] snap_root;
  logic [        LABELS-1:0][ LABEL_W-1:0] root_of;
  logic [        LABELS-1:0][  WORD_W-1:0] link_word;
  logic [        LABELS-1:0]               link_written;

  // Outputs that the link checks do not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        LABELS-1:0]               merged;
  logic [        LABELS-1:0]               closed;
  logic [        LABELS-1:0]               root_ok;
  logic [        LABELS-1:0]               link_ok;
  logic [               1:0]               root_asked;
  logic [               1:0][ LABEL_W-1:0] root_asked_label;
  logic [               1:0][ LABEL_W-1:0] root_asked_root;
  logic [               1:0]               link_asked;
  logic [               1:0][ LABEL_W-1:0] link_asked_label;
  logic [        LABELS-1:0]               open;
  logic [        LABELS-1:0]               open_added;
  logic [FEAT_MERGE_LANES:0][  LABELS-1:0] open_merged;
  logic [        LABELS-1:0]               open_here;
  logic [         SLOTS-1:0][F_AREA_W-1:0] pixels;
  logic [         SLOTS-1:0][F_AREA_W-1:0] areas_next;
  logic [        SLOT_W-1:0]               end_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_label_track u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_take       (1'b0),
      .beat_data       ('0),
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
      .featop_take     (1'b0),
      .featop_data     ('0),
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

  usk_eqt_copy_track #(
      .WIDTH(WORD_W),
      .DEPTH(LABELS)
  ) u_link_track (
      .clk    (clk),
      .rst_n  (rst_n),
      .we     (merge_valid),
      .waddr  (merge_source),
      .wdata  (merge_word),
      .written(link_written),
      .word   (link_word)
  );

  function automatic logic [LABEL_W-1:0] word_parent(input logic [WORD_W-1:0] word);
    return word[LABEL_W+RANK_W-1-:LABEL_W];
  endfunction

  function automatic logic [RANK_W-1:0] word_rank(input logic [WORD_W-1:0] word);
    return word[RANK_W-1:0];
  endfunction

  // A label of the current row's tree that no release can reach
  function automatic logic kept(input logic [LABEL_W-1:0] label);
    return live[label] && (snap_root[label] == label || u_track.born_cur[label]);
  endfunction

  // The last link written for a label names a live label of lower rank
  function automatic logic link_sound(input logic [LABEL_W-1:0] label);
    logic [LABEL_W-1:0] parent;
    logic [ RANK_W-1:0] parent_rank;
    parent      = word_parent(link_word[label]);
    parent_rank = word_rank(link_word[label]);
    return link_written[label] && parent_rank == rank[parent] && rank[parent] < rank[label] &&
        live[parent] && live[label];
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  // The proof states the tree facts for every label in every cycle. Here
  // they are checked for the labels that a merge or a link lookup names.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic [LABEL_W-1:0] label;
    logic [LABEL_W-1:0] parent;
    logic               label_sound;
    logic               label_kept;
    logic               parent_kept;
    logic               stage_sound;

    assign label       = link_label[lane];
    assign parent      = word_parent(link_word[label]);
    assign label_sound = link_sound(label);
    assign label_kept  = kept(label);
    assign parent_kept = kept(parent);
    assign stage_sound = link_sound(stage_label[lane]);

    h_link_root :
    assert property (merge_valid[lane] |-> kept(merge_source[lane]) && kept(merge_target[lane]))
    else $error("usk_eqt_link: merged root was released since the swap");

    h_link_merged :
    assert property (link_req[lane] && merged_cur[label] |->
                     label_sound && root_of[label] != label && root_of[label] == root_of[parent] &&
                     label_kept && parent_kept)
    else $error("usk_eqt_link: link of a merged label is not sound");

    h_link_read :
    assert property (stage_valid[lane] && stage_read[lane] && stage_merged[lane] |->
                     stage_sound && copy_rdata[lane] == link_word[stage_label[lane]])
    else $error("usk_eqt_link: link copy read does not return the last link written");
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
  logic [1:0]                         copy_hold;

  assign queue_count = {queue_count1, queue_count0};
  assign copy_hold   = {copy_hold1, copy_hold0};

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic [BANKS-1:0] over;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign over[bank] = queue_count[copy][bank] > COUNT_W'(HOLD_AT);

      h_link_queue :
      assert property (6'(queue_count[copy][bank]) <= 6'(QUEUE) &&
                       (!over[bank] || 6'(queue_count[copy][bank]) + merge_budget <= 6'(QUEUE)))
      else $error("usk_eqt_link: write queue without room for the merges still due");
    end

    h_link_hold :
    assert property (copy_hold[copy] == |over)
    else $error("usk_eqt_link: copy hold does not match its queues");
  end

endmodule
