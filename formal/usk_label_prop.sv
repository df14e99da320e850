// =============================================================================
// usk_label_prop.sv : labeling, label recycling and pixel-count properties
// =============================================================================

module usk_label_prop
  import usk_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   beat_take,
    // Only the foreground and frame flags of a beat are watched
    /* verilator lint_off UNUSEDSIGNAL */
    input usk_beat_t                              beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // Two allocations, merges and releases per clock
    input logic        [        1:0]              alloc_take,
    input logic        [        1:0][LABEL_W-1:0] alloc_label,
    input logic        [        1:0][ RANK_W-1:0] alloc_rank,
    input logic        [        1:0]              merge_valid,
    input logic        [        1:0][LABEL_W-1:0] merge_source,
    input logic        [        1:0][LABEL_W-1:0] merge_target,
    input logic        [        1:0][ RANK_W-1:0] merge_rank,
    input logic        [        1:0]              release_valid,
    input logic        [        1:0][LABEL_W-1:0] release_label,
    input logic                                   free_valid,
    input logic        [LABEL_W-1:0]              free_label,
    input logic                                   featop_take,
    // Labels, ranks, areas and lane valids of the operations are watched
    /* verilator lint_off UNUSEDSIGNAL */
    input usk_featop_t                            featop_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SUM_W = F_AREA_W;

  // ===========================================================================
  // Labels as the table sees them
  // ===========================================================================
  // live: allocated and not yet freed. merged: linked into another root.
  // closed: its component was closed towards the feature store.
  logic [LABELS-1:0]             live;
  logic [LABELS-1:0]             merged;
  logic [LABELS-1:0]             closed;
  logic [LABELS-1:0][RANK_W-1:0] rank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live   <= '0;
      merged <= '0;
      closed <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (merge_valid[lane]) merged[merge_source[lane]] <= 1'b1;
      end
      if (featop_take) begin
        for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
          if (featop_data.close_valid[i]) closed[featop_data.close[i].label] <= 1'b1;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (release_valid[lane]) live[release_label[lane]] <= 1'b0;
      end
      if (free_valid) live[free_label] <= 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_take[lane]) begin
          live[alloc_label[lane]]   <= 1'b1;
          merged[alloc_label[lane]] <= 1'b0;
          closed[alloc_label[lane]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (alloc_take[lane]) rank[alloc_label[lane]] <= alloc_rank[lane];
    end
  end

  // ===========================================================================
  // Labels as the feature stream sees them
  // ===========================================================================
  // The stream runs behind the table, so a label is open from its fresh add
  // until the stream merges it away or closes it. Inside one transfer adds
  // come first, then merges in lane order, then closes, then the frame end.
  logic [LABELS-1:0]             open;
  logic [LABELS-1:0][SLOT_W-1:0] frame;
  logic [LABELS-1:0]             open_added;
  logic [LABELS-1:0]             open_merged [FEAT_MERGE_LANES+1];
  logic [LABELS-1:0]             open_closed;

  always_comb begin
    open_added = open;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (featop_data.add_valid[i] && featop_data.add[i].fresh) begin
        open_added[featop_data.add[i].label] = 1'b1;
      end
    end
    open_merged[0] = open_added;
    for (int i = 0; i < FEAT_MERGE_LANES; i++) begin
      open_merged[i+1] = open_merged[i];
      if (featop_data.merge_valid[i]) open_merged[i+1][featop_data.merge[i].loser] = 1'b0;
    end
    open_closed = open_merged[FEAT_MERGE_LANES];
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
      if (featop_data.close_valid[i]) open_closed[featop_data.close[i].label] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
    end else if (featop_take) begin
      open <= open_closed;
    end
  end

  always_ff @(posedge clk) begin
    if (featop_take) begin
      for (int i = 0; i < FEAT_ADD_LANES; i++) begin
        if (featop_data.add_valid[i] && featop_data.add[i].fresh) begin
          frame[featop_data.add[i].label] <= featop_data.add[i].slot;
        end
      end
    end
  end

  // ===========================================================================
  // Foreground pixels and run areas per frame
  // ===========================================================================
  logic [ SLOTS-1:0][SUM_W-1:0] pixels;
  logic [ SLOTS-1:0][SUM_W-1:0] areas;
  logic [ SUM_W-1:0]            beat_pixels;
  logic [ SLOTS-1:0][SUM_W-1:0] areas_next;
  logic [SLOT_W-1:0]            end_slot;

  always_comb begin
    beat_pixels = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_pixels = beat_pixels + SUM_W'(beat_data.fg[lane] && beat_data.in_frame[lane]);
    end
    if (beat_data.flush) beat_pixels = '0;
  end

  // One transfer can carry runs of two frames, so every lane counts for
  // its own slot
  assign end_slot = featop_data.frame_end.slot;

  always_comb begin
    areas_next = areas;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (featop_data.add_valid[i]) begin
        areas_next[featop_data.add[i].slot] = areas_next[featop_data.add[i].slot] +
            SUM_W'(featop_data.add[i].area);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pixels <= '0;
      areas  <= '0;
    end else begin
      if (beat_take) begin
        if (beat_data.first_row && beat_data.first_beat) begin
          pixels[beat_data.slot] <= beat_pixels;
        end else begin
          pixels[beat_data.slot] <= pixels[beat_data.slot] + beat_pixels;
        end
      end
      if (featop_take) begin
        areas <= areas_next;
        if (featop_data.frame_end_valid) areas[end_slot] <= '0;
      end
    end
  end

  logic [LABELS-1:0] open_here;

  always_comb begin
    for (int l = 0; l < LABELS; l++) begin
      open_here[l] = open_closed[l] && frame[l] == end_slot;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Allocation and release: a label is handed out only while free and freed
  // once. A root is freed only after its close.
  always_comb begin
    if (rst_n) begin
      p_free_closed :
      assert (!free_valid || (live[free_label] && !merged[free_label] && closed[free_label]));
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

  // Feature operations name open labels in stream order, and a fresh
  // label's rank is its first run's row and start column
  for (genvar i = 0; i < FEAT_ADD_LANES; i++) begin : g_add
    logic               taken;
    logic [LABEL_W-1:0] label;

    assign taken = featop_take && featop_data.add_valid[i] && featop_data.add[i].label != NO_LABEL;
    assign label = featop_data.add[i].label;

    always_comb begin
      if (rst_n && taken) begin
        if (featop_data.add[i].fresh) begin
          p_fresh_new : assert (!open[label]);
          p_fresh_rank :
          assert (rank[label] == {featop_data.add[i].row, featop_data.add[i].x_start});
        end else begin
          p_add_open : assert (open_added[label]);
        end
      end
    end
  end

  for (genvar i = 0; i < FEAT_MERGE_LANES; i++) begin : g_merge
    always_comb begin
      if (rst_n && featop_take && featop_data.merge_valid[i]) begin
        p_merge_op_open :
        assert (open_merged[i][featop_data.merge[i].winner] &&
                open_merged[i][featop_data.merge[i].loser] &&
                featop_data.merge[i].winner != featop_data.merge[i].loser);
      end
    end
  end

  for (genvar i = 0; i < FEAT_CLOSE_LANES; i++) begin : g_close
    always_comb begin
      if (rst_n && featop_take && featop_data.close_valid[i]) begin
        p_close_open : assert (open_merged[FEAT_MERGE_LANES][featop_data.close[i].label]);
      end
    end
  end

  // At a frame end every component of the frame is closed, and the run areas
  // and unlabeled pixels add up to the foreground pixels
  always_comb begin
    if (rst_n && featop_take && featop_data.frame_end_valid) begin
      p_all_closed : assert (open_here == '0);
      p_pixel_sum :
      assert (areas_next[end_slot] + SUM_W'(featop_data.frame_end.unlabeled) == pixels[end_slot]);
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      c_merge : cover (merge_valid != '0);
      c_release : cover (release_valid != '0);
      c_close : cover (featop_take && featop_data.close_valid != '0);
      c_frame_end : cover (featop_take && featop_data.frame_end_valid && pixels[end_slot] != '0);
      c_free : cover (free_valid);
    end
  end

endmodule
