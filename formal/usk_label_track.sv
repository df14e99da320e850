// =============================================================================
// usk_label_track.sv : reference label states, open components and areas
// =============================================================================

module usk_label_track
  import usk_pkg::*;
#(
    parameter int unsigned SUM_W = F_AREA_W
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          beat_take,
    // Only the foreground and frame flags of a beat are watched
    /* verilator lint_off UNUSEDSIGNAL */
    input  usk_beat_t                                     beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [               1:0]              alloc_take,
    input  logic        [               1:0][LABEL_W-1:0] alloc_label,
    input  logic        [               1:0][ RANK_W-1:0] alloc_rank,
    input  logic        [               1:0]              merge_valid,
    input  logic        [               1:0][LABEL_W-1:0] merge_source,
    input  logic        [               1:0][LABEL_W-1:0] merge_target,
    input  logic        [               1:0]              merge_stored,
    input  logic                                          swap,
    input  logic                                          row_done,
    input  logic        [               1:0]              root_req,
    input  logic        [               1:0][LABEL_W-1:0] root_label,
    input  logic        [               1:0]              link_req,
    input  logic        [               1:0][LABEL_W-1:0] link_label,
    input  logic        [               1:0]              release_valid,
    input  logic        [               1:0][LABEL_W-1:0] release_label,
    input  logic        [    DONE_LANES-1:0]              free_valid,
    input  logic        [    DONE_LANES-1:0][LABEL_W-1:0] free_label,
    input  logic                                          featop_take,
    // Labels, slots, areas and lane valids of the operations are watched
    /* verilator lint_off UNUSEDSIGNAL */
    input  usk_featop_t                                   featop_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [        LABELS-1:0]              live,
    output logic        [        LABELS-1:0]              merged,
    output logic        [        LABELS-1:0]              closed,
    output logic        [        LABELS-1:0][ RANK_W-1:0] rank,
    output logic        [        LABELS-1:0][LABEL_W-1:0] snap_root,
    output logic        [        LABELS-1:0][LABEL_W-1:0] root_of,
    output logic        [        LABELS-1:0]              root_ok,
    output logic        [        LABELS-1:0]              link_ok,
    output logic        [               1:0]              root_asked,
    output logic        [               1:0][LABEL_W-1:0] root_asked_label,
    output logic        [               1:0][LABEL_W-1:0] root_asked_root,
    output logic        [               1:0]              link_asked,
    output logic        [               1:0][LABEL_W-1:0] link_asked_label,
    output logic        [        LABELS-1:0]              open,
    output logic        [        LABELS-1:0]              open_added,
    output logic        [FEAT_MERGE_LANES:0][ LABELS-1:0] open_merged,
    output logic        [        LABELS-1:0]              open_here,
    output logic        [         SLOTS-1:0][  SUM_W-1:0] pixels,
    output logic        [         SLOTS-1:0][  SUM_W-1:0] areas_next,
    output logic        [        SLOT_W-1:0]              end_slot
);

  // ===========================================================================
  // Labels as the table sees them
  // ===========================================================================
  // live: allocated and not yet freed. merged: linked into another root.
  // closed: its component was closed towards the feature store.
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
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (free_valid[lane]) live[free_label[lane]] <= 1'b0;
      end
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
  // Reference forest
  // ===========================================================================
  // root_of follows the merges in lane order. The table's merge bitmaps swap
  // when a flatten starts, and the flatten resolves every label to its root
  // at that moment, so snap_root is taken at the swap.
  logic [LABELS-1:0][LABEL_W-1:0] root_next;

  always_comb begin
    root_next = root_of;
    for (int lane = 0; lane < 2; lane++) begin
      if (merge_valid[lane]) begin
        logic [LABEL_W-1:0] target_root;
        target_root = root_next[merge_target[lane]];
        for (int l = 0; l < LABELS; l++) begin
          if (root_next[l] == merge_source[lane]) root_next[l] = target_root;
        end
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (alloc_take[lane]) root_next[alloc_label[lane]] = alloc_label[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LABELS; l++) begin
        root_of[l]   <= LABEL_W'(l);
        snap_root[l] <= LABEL_W'(l);
      end
    end else begin
      root_of <= root_next;
      if (swap) snap_root <= root_of;
    end
  end

  // ===========================================================================
  // Labels the next row can look up
  // ===========================================================================
  // A row stores the labels born in it and the roots it took over from the
  // row before, less the merge sources that its run list never named. The
  // next row looks them up from the swap until its own row_done, and looks
  // up the links of roots as of the swap.
  logic [LABELS-1:0]              root_at_start;
  logic [LABELS-1:0]              born_cur;
  logic [LABELS-1:0]              unstored_cur;
  logic [LABELS-1:0]              stored_prev;
  logic [LABELS-1:0]              stored_next;
  logic [LABELS-1:0]              linkable;
  logic                           lookups_open;
  logic [       1:0]              stored_due;
  logic [       1:0][LABEL_W-1:0] stored_source;

  always_comb begin
    for (int l = 0; l < LABELS; l++) begin
      stored_next[l] = live[l] && (born_cur[l] || root_at_start[l]) && !unstored_cur[l];
    end
  end

  always_comb begin
    for (int l = 0; l < LABELS; l++) begin
      root_ok[l] = lookups_open && live[l] && stored_prev[l];
      link_ok[l] = lookups_open && live[l] && linkable[l] && snap_root[l] == LABEL_W'(l);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_at_start <= '0;
      born_cur      <= '0;
      unstored_cur  <= '0;
      stored_prev   <= '0;
      linkable      <= '0;
      lookups_open  <= 1'b0;
      stored_due    <= '0;
    end else begin
      stored_due <= merge_valid;
      for (int lane = 0; lane < 2; lane++) begin
        if (stored_due[lane] && !merge_stored[lane]) unstored_cur[stored_source[lane]] <= 1'b1;
      end
      if (row_done) lookups_open <= 1'b0;
      if (swap) begin
        lookups_open <= 1'b1;
        born_cur     <= '0;
        unstored_cur <= '0;
        stored_prev  <= stored_next;
        linkable     <= '0;
        for (int l = 0; l < LABELS; l++) begin
          root_at_start[l] <= root_of[l] == LABEL_W'(l);
          if (stored_next[l]) linkable[root_of[l]] <= 1'b1;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_take[lane]) begin
          born_cur[alloc_label[lane]]     <= 1'b1;
          unstored_cur[alloc_label[lane]] <= 1'b0;
          stored_prev[alloc_label[lane]]  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) stored_source <= merge_source;

  // ===========================================================================
  // Lookups in flight
  // ===========================================================================
  // Answers come two cycles after their request. The expected root is read
  // in the request cycle, as the table picks its merged bits then.
  logic [1:0]              root_stage;
  logic [1:0][LABEL_W-1:0] root_stage_label;
  logic [1:0][LABEL_W-1:0] root_stage_root;
  logic [1:0]              link_stage;
  logic [1:0][LABEL_W-1:0] link_stage_label;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_stage <= '0;
      root_asked <= '0;
      link_stage <= '0;
      link_asked <= '0;
    end else begin
      root_stage <= root_req;
      root_asked <= root_stage;
      link_stage <= link_req;
      link_asked <= link_stage;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      root_stage_label[lane] <= root_label[lane];
      root_stage_root[lane]  <= snap_root[root_label[lane]];
      link_stage_label[lane] <= link_label[lane];
    end
    root_asked_label <= root_stage_label;
    root_asked_root  <= root_stage_root;
    link_asked_label <= link_stage_label;
  end

  // ===========================================================================
  // Labels as the feature stream sees them
  // ===========================================================================
  // The stream runs behind the table, so a label is open from its fresh add
  // until the stream merges it away or closes it. Inside one transfer adds
  // come first, then merges in lane order, then closes, then the frame end.
  logic [LABELS-1:0][SLOT_W-1:0] frame;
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
  logic [SLOTS-1:0][SUM_W-1:0] areas;
  logic [SUM_W-1:0]            beat_pixels;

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

  always_comb begin
    for (int l = 0; l < LABELS; l++) begin
      open_here[l] = open_closed[l] && frame[l] == end_slot;
    end
  end

endmodule
