// =============================================================================
// usk_label_prop.sv : labeling, label recycling and pixel-count properties
// =============================================================================

module usk_label_prop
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
  // Table contents
  // ===========================================================================
  usk_eqt_prop u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .root_req        (root_req),
      .root_label      (root_label),
      .root_merged     (root_merged),
      .root_parent     (root_parent),
      .root_rank       (root_rank),
      .root_poison     (root_poison),
      .root_wait       (root_wait),
      .link_req        (link_req),
      .link_label      (link_label),
      .link_merged     (link_merged),
      .link_parent     (link_parent),
      .link_rank       (link_rank),
      .link_poison     (link_poison),
      .flat_valid      (flat_valid),
      .flat_ready      (flat_ready),
      .flat_winner     (flat_winner),
      .flat_loser      (flat_loser),
      .flat_poison     (flat_poison),
      .table_write     (table_write),
      .table_waddr     (table_waddr),
      .table_wparent   (table_wparent),
      .table_wrank     (table_wrank),
      .release_valid   (release_valid),
      .release_label   (release_label),
      .alloc_take      (alloc_take),
      .alloc_label     (alloc_label),
      .live            (live),
      .rank            (rank),
      .snap_root       (snap_root),
      .root_of         (root_of),
      .root_ok         (root_ok),
      .link_ok         (link_ok),
      .root_asked      (root_asked),
      .root_asked_label(root_asked_label),
      .root_asked_root (root_asked_root),
      .link_asked      (link_asked),
      .link_asked_label(link_asked_label)
  );

  // Merges stop in the third cycle of merge_hold, and the row ends only
  // after its last merge has reached the log
  logic [1:0] merge_q;
  logic [1:0] hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_q <= '0;
      hold_q  <= '0;
    end else begin
      merge_q <= merge_valid;
      hold_q  <= {hold_q[0], merge_hold};
    end
  end

  always_comb begin
    if (rst_n) begin
      p_merge_hold : assert (merge_valid == '0 || !(merge_hold && hold_q == 2'b11));
      p_row_quiet : assert (!row_done || (merge_valid == '0 && merge_q == '0));
      p_merge_pair :
      assert (merge_valid != 2'b11 ||
              (merge_source[1] != merge_source[0] && merge_target[1] != merge_source[0]));
    end
  end

  // Lookups name labels that the row before stored
  for (genvar lane = 0; lane < 2; lane++) begin : g_lookup
    always_comb begin
      if (rst_n) begin
        p_root_ok : assert (!root_req[lane] || root_ok[root_label[lane]]);
        p_link_ok : assert (!link_req[lane] || link_ok[link_label[lane]]);
      end
    end
  end

  // Allocation and release: a label is handed out only while free and freed
  // once. A root is freed only after its close.
  for (genvar lane = 0; lane < DONE_LANES; lane++) begin : g_free
    logic [LABEL_W-1:0] root;

    assign root = free_label[lane];

    always_comb begin
      if (rst_n) begin
        p_free_closed : assert (!free_valid[lane] || (live[root] && !merged[root] && closed[root]));
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    always_comb begin
      if (rst_n) begin
        p_alloc_free :
        assert (!alloc_take[lane] || (alloc_label[lane] != NO_LABEL && !live[alloc_label[lane]]));
        p_release_merged :
        assert (!release_valid[lane] || (live[release_label[lane]] && merged[release_label[lane]]));
      end
    end

    // Merges link a root to a lower-ranked root
    always_comb begin
      if (rst_n && merge_valid[lane]) begin
        p_merge_live : assert (live[merge_source[lane]] && live[merge_target[lane]]);
        p_merge_roots : assert (!merged[merge_source[lane]] && !merged[merge_target[lane]]);
        p_merge_distinct : assert (merge_source[lane] != merge_target[lane]);
        p_merge_rank : assert (merge_rank[lane] == rank[merge_target[lane]]);
        p_rank_order : assert (rank[merge_target[lane]] < rank[merge_source[lane]]);
      end
    end
  end

  // A fresh label's rank is its first run's row and start column
  for (genvar i = 0; i < FEAT_ADD_LANES; i++) begin : g_add
    always_comb begin
      if (rst_n && featop_take && featop_data.add_valid[i] && featop_data.add[i].fresh) begin
        p_fresh_rank :
        assert (rank[featop_data.add[i].label] ==
                {featop_data.add[i].row, featop_data.add[i].x_start});
      end
    end
  end

  // At a frame end the run areas and unlabeled pixels add up to the
  // foreground pixels
  always_comb begin
    if (rst_n && featop_take && featop_data.frame_end_valid) begin
      p_pixel_sum :
      assert (areas_next[end_slot] + SUM_W'(featop_data.frame_end.unlabeled) == pixels[end_slot]);
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // Frames whose stream carried a flattened merge, counted at their ends
  logic       merge_seen;
  logic [1:0] frames_merged;
  logic       merge_taken;

  assign merge_taken = featop_take && featop_data.merge_valid != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_seen    <= 1'b0;
      frames_merged <= '0;
    end else if (featop_take) begin
      if (featop_data.frame_end_valid) begin
        merge_seen <= 1'b0;
        if ((merge_seen || merge_taken) && frames_merged != 2'd3)
          frames_merged <= frames_merged + 1'b1;
      end else if (merge_taken) begin
        merge_seen <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_merge : cover (merge_valid != '0);
      c_swap : cover (swap);
      c_flatten : cover (flat_valid != '0 && flat_ready);
      c_table_write : cover (table_write != '0);
      c_root_merged : cover (root_asked != '0 && (root_merged & ~root_wait) != '0);
      c_release : cover (release_valid != '0);
      c_close : cover (featop_take && featop_data.close_valid != '0);
      c_frame_end : cover (featop_take && featop_data.frame_end_valid && pixels[end_slot] != '0);
      c_frame_end_second :
      cover (featop_take && featop_data.frame_end_valid && end_slot == SLOT_W'(1));
      c_free : cover (free_valid != '0);
      c_two_frames_merged :
      cover (featop_take && featop_data.frame_end_valid && frames_merged == 2'd1 &&
             (merge_seen || merge_taken));
    end
  end

endmodule
