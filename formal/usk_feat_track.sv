// =============================================================================
// usk_feat_track.sv : reference closes, records and areas per frame
// =============================================================================

module usk_feat_track
  import usk_pkg::*;
#(
    parameter int unsigned SUM_W   = F_AREA_W,
    parameter int unsigned TOTAL_W = LABEL_W + 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         featop_take,
    // Labels, areas, slots and lane valids of the operations are watched
    /* verilator lint_off UNUSEDSIGNAL */
    input  usk_featop_t                                  featop_data,
    input  logic           [DONE_LANES-1:0]              done_take,
    input  usk_done_t      [DONE_LANES-1:0]              done_data,
    input  logic                                         rec_take,
    input  usk_rec_entry_t                               rec_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [DONE_LANES-1:0]              free_take,
    input  logic           [DONE_LANES-1:0][LABEL_W-1:0] free_label,
    output logic           [    LABELS-1:0]              owed,
    output logic           [    LABELS-1:0]              owed_here,
    output logic           [    LABELS-1:0]              recorded,
    output logic           [    LABELS-1:0]              open,
    output logic           [    SLOT_W-1:0]              frame           [LABELS],
    output logic           [    SLOT_W-1:0]              owed_slot       [LABELS],
    output logic           [     SUM_W-1:0]              label_area      [LABELS],
    output logic           [     SUM_W-1:0]              close_area      [LABELS],
    output logic           [     SLOTS-1:0]              ended,
    output logic           [     SLOTS-1:0][  SUM_W-1:0] counted,
    output logic           [     SLOTS-1:0][  SUM_W-1:0] live_area,
    output logic           [     SLOTS-1:0][  SUM_W-1:0] owed_area,
    output logic           [     SLOTS-1:0][  SUM_W-1:0] expect_area,
    output logic           [     SLOTS-1:0][TOTAL_W-1:0] expect_count,
    output logic           [     SLOTS-1:0][ AREA_W-1:0] expect_unlabeled,
    output logic           [     SLOTS-1:0][  SUM_W-1:0] done_area,
    output logic           [     SLOTS-1:0][  SUM_W-1:0] queue_area,
    output logic           [     SLOTS-1:0][TOTAL_W-1:0] queue_count,
    output logic                                         rec_component,
    output logic                                         rec_end,
    output logic           [          26:0]              rec_filtered
);

  // ===========================================================================
  // Operations per frame
  // ===========================================================================
  // Run areas and closes are summed per slot until the frame end, which
  // latches them as the frame's expected totals. One transfer can carry runs
  // of two frames, so every lane counts for its own slot.
  logic [ SLOTS-1:0][  SUM_W-1:0] run_area;
  logic [ SLOTS-1:0][TOTAL_W-1:0] closes;
  logic [ SLOTS-1:0][  SUM_W-1:0] run_area_next;
  logic [ SLOTS-1:0][TOTAL_W-1:0] closes_next;
  logic [SLOT_W-1:0]              end_slot;

  assign end_slot = featop_data.frame_end.slot;

  always_comb begin
    run_area_next = run_area;
    closes_next   = closes;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (featop_data.add_valid[i]) begin
        run_area_next[featop_data.add[i].slot] = run_area_next[featop_data.add[i].slot] +
            SUM_W'(featop_data.add[i].area);
      end
    end
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
      if (featop_data.close_valid[i]) begin
        closes_next[featop_data.close[i].slot] = closes_next[featop_data.close[i].slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_area <= '0;
      closes   <= '0;
    end else if (featop_take) begin
      run_area <= run_area_next;
      closes   <= closes_next;
      if (featop_data.frame_end_valid) begin
        run_area[end_slot] <= '0;
        closes[end_slot]   <= '0;
      end
    end
  end

  assign counted = run_area;

  always_ff @(posedge clk) begin
    if (featop_take && featop_data.frame_end_valid) begin
      expect_area[end_slot]      <= run_area_next[end_slot];
      expect_count[end_slot]     <= closes_next[end_slot];
      expect_unlabeled[end_slot] <= featop_data.frame_end.unlabeled;
    end
  end

  // ===========================================================================
  // Label areas
  // ===========================================================================
  // Each open label holds the area of its runs and of the labels merged into
  // it, in the order of the operation's lanes. A close moves the area to
  // close_area, where it waits for the label's record. live_area and
  // owed_area are the per-slot sums of both, kept by their changes.
  // The arrays are copied only in cycles that change them, because a copy of
  // every label in every evaluation slows the simulator down several times.
  always_ff @(posedge clk) begin : update
    logic [LABELS-1:0]            open_v;
    logic [SLOT_W-1:0]            frame_v[LABELS];
    logic [ SUM_W-1:0]            area_v [LABELS];
    logic [ SUM_W-1:0]            close_v[LABELS];
    logic [ SLOTS-1:0][SUM_W-1:0] live_v;
    logic [ SLOTS-1:0][SUM_W-1:0] owed_v;

    if (featop_take || done_take != '0) begin
      open_v  = open;
      frame_v = frame;
      area_v  = label_area;
      close_v = close_area;
      live_v  = live_area;
      owed_v  = owed_area;

      // A fresh label starts empty whichever lane takes it fresh
      for (int i = 0; i < FEAT_ADD_LANES; i++) begin
        if (featop_take && featop_data.add_valid[i] && featop_data.add[i].fresh) begin
          open_v[featop_data.add[i].label]  = 1'b1;
          frame_v[featop_data.add[i].label] = featop_data.add[i].slot;
          area_v[featop_data.add[i].label]  = '0;
        end
      end

      for (int i = 0; i < FEAT_ADD_LANES; i++) begin
        if (featop_take && featop_data.add_valid[i]) begin
          area_v[featop_data.add[i].label] = area_v[featop_data.add[i].label] +
              SUM_W'(featop_data.add[i].area);
          live_v[featop_data.add[i].slot] = live_v[featop_data.add[i].slot] +
              SUM_W'(featop_data.add[i].area);
        end
      end

      for (int i = 0; i < FEAT_MERGE_LANES; i++) begin
        if (featop_take && featop_data.merge_valid[i]) begin
          area_v[featop_data.merge[i].winner] = area_v[featop_data.merge[i].winner] +
              area_v[featop_data.merge[i].loser];
          area_v[featop_data.merge[i].loser] = '0;
          open_v[featop_data.merge[i].loser] = 1'b0;
        end
      end

      for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
        if (featop_take && featop_data.close_valid[i]) begin
          close_v[featop_data.close[i].label] = area_v[featop_data.close[i].label];
          live_v[featop_data.close[i].slot] = live_v[featop_data.close[i].slot] -
              area_v[featop_data.close[i].label];
          owed_v[featop_data.close[i].slot] = owed_v[featop_data.close[i].slot] +
              area_v[featop_data.close[i].label];
          area_v[featop_data.close[i].label] = '0;
          open_v[featop_data.close[i].label] = 1'b0;
        end
      end

      for (int l = 0; l < DONE_LANES; l++) begin
        if (done_take[l] && !done_data[l].frame_end) begin
          owed_v[owed_slot[done_data[l].label]] = owed_v[owed_slot[done_data[l].label]] -
              close_area[done_data[l].label];
        end
      end

      open       <= open_v;
      frame      <= frame_v;
      label_area <= area_v;
      close_area <= close_v;
      live_area  <= live_v;
      owed_area  <= owed_v;
    end

    if (!rst_n) begin
      open       <= '0;
      label_area <= '{default: '0};
      live_area  <= '0;
      owed_area  <= '0;
      ended      <= '0;
    end else begin
      if (featop_take && featop_data.frame_end_valid) ended[end_slot] <= 1'b1;
      if (done_take[0] && done_data[0].frame_end) ended[done_data[0].slot] <= 1'b0;
    end
  end

  // ===========================================================================
  // Labels
  // ===========================================================================
  // owed: closed and waiting for its record. recorded: record out, waiting to
  // be freed. A frame end is taken only in lane 0, alone.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed     <= '0;
      recorded <= '0;
    end else begin
      if (featop_take) begin
        for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
          if (featop_data.close_valid[i]) owed[featop_data.close[i].label] <= 1'b1;
        end
      end
      for (int l = 0; l < DONE_LANES; l++) begin
        if (done_take[l] && !done_data[l].frame_end) begin
          owed[done_data[l].label]     <= 1'b0;
          recorded[done_data[l].label] <= 1'b1;
        end
      end
      for (int l = 0; l < DONE_LANES; l++) begin
        if (free_take[l]) recorded[free_label[l]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (featop_take) begin
      for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
        if (featop_data.close_valid[i])
          owed_slot[featop_data.close[i].label] <= featop_data.close[i].slot;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LABELS; l++) owed_here[l] = owed[l] && owed_slot[l] == done_data[0].slot;
  end

  // ===========================================================================
  // Records out of the store and out of the queue
  // ===========================================================================
  logic          [SUM_W-1:0] rec_area;

  // Only the area and the filtered count are read
  /* verilator lint_off UNUSEDSIGNAL */
  usk_comp_rec_t             rec_component_fields;
  usk_end_rec_t              rec_end_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  // Records dropped by the filter are counted in the frame-end record
  assign rec_component_fields = usk_comp_rec_t'(rec_data.data);
  assign rec_end_fields       = usk_end_rec_t'(rec_data.data);
  assign rec_area             = SUM_W'(rec_component_fields.area);
  assign rec_filtered         = rec_end_fields.filtered;
  assign rec_component        = rec_take && rec_data.kind == ENTRY_COMPONENT;
  assign rec_end              = rec_take && rec_data.kind == ENTRY_FRAME_END;

  logic [SLOTS-1:0][SUM_W-1:0] done_area_next;

  always_comb begin
    done_area_next = done_area;
    for (int l = 0; l < DONE_LANES; l++) begin
      if (done_take[l] && done_data[l].frame_end) begin
        done_area_next[done_data[l].slot] = '0;
      end else if (done_take[l]) begin
        done_area_next[done_data[l].slot] = done_area_next[done_data[l].slot] +
            SUM_W'(done_data[l].feat.area);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_area   <= '0;
      queue_area  <= '0;
      queue_count <= '0;
    end else begin
      done_area <= done_area_next;
      if (rec_end) begin
        queue_area[rec_data.slot]  <= '0;
        queue_count[rec_data.slot] <= '0;
      end else if (rec_component) begin
        queue_area[rec_data.slot]  <= queue_area[rec_data.slot] + rec_area;
        queue_count[rec_data.slot] <= queue_count[rec_data.slot] + 1'b1;
      end
    end
  end

endmodule
