// =============================================================================
// usk_feat_prop.sv : one record per component and area-sum properties
// =============================================================================

module usk_feat_prop
  import usk_pkg::*;
#(
    parameter int unsigned SUM_W = F_AREA_W
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         featop_take,
    input usk_featop_t                                  featop_data,
    input logic           [DONE_LANES-1:0]              done_take,
    input usk_done_t      [DONE_LANES-1:0]              done_data,
    input logic                                         rec_take,
    input usk_rec_entry_t                               rec_data,
    input logic           [DONE_LANES-1:0]              free_take,
    input logic           [DONE_LANES-1:0][LABEL_W-1:0] free_label,
    input logic           [     SLOTS-1:0]              end_pending,
    input logic           [    SLOT_W-1:0]              watch,
    input logic           [    LABELS-1:0]              rules_open,
    input logic           [    LABELS-1:0][ SLOT_W-1:0] rules_frame,
    input logic           [    LABELS-1:0]              rules_closed
);

  localparam int unsigned TOTAL_W = LABEL_W + 8;

  logic [LABELS-1:0]              owed;
  logic [LABELS-1:0]              owed_here;
  logic [LABELS-1:0]              recorded;
  logic [LABELS-1:0]              open;
  logic [SLOT_W-1:0]              frame            [LABELS];
  logic [SLOT_W-1:0]              owed_slot        [LABELS];
  logic [ SUM_W-1:0]              label_area       [LABELS];
  logic [ SUM_W-1:0]              close_area       [LABELS];
  logic [ SLOTS-1:0]              ended;
  logic [ SLOTS-1:0][  SUM_W-1:0] counted;
  logic [ SLOTS-1:0][  SUM_W-1:0] live_area;
  logic [ SLOTS-1:0][  SUM_W-1:0] owed_area;
  logic [ SLOTS-1:0][  SUM_W-1:0] expect_area;
  logic [ SLOTS-1:0][TOTAL_W-1:0] expect_count;
  logic [ SLOTS-1:0][ AREA_W-1:0] expect_unlabeled;
  logic [ SLOTS-1:0][  SUM_W-1:0] done_area;
  logic [ SLOTS-1:0][  SUM_W-1:0] queue_area;
  logic [ SLOTS-1:0][TOTAL_W-1:0] queue_count;
  logic                           rec_component;
  logic                           rec_end;
  logic [      26:0]              rec_filtered;

  // ===========================================================================
  // Reference closes, records and areas
  // ===========================================================================
  usk_feat_track #(
      .SUM_W  (SUM_W),
      .TOTAL_W(TOTAL_W)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .featop_take     (featop_take),
      .featop_data     (featop_data),
      .done_take       (done_take),
      .done_data       (done_data),
      .rec_take        (rec_take),
      .rec_data        (rec_data),
      .free_take       (free_take),
      .free_label      (free_label),
      .owed            (owed),
      .owed_here       (owed_here),
      .recorded        (recorded),
      .open            (open),
      .frame           (frame),
      .owed_slot       (owed_slot),
      .label_area      (label_area),
      .close_area      (close_area),
      .ended           (ended),
      .counted         (counted),
      .live_area       (live_area),
      .owed_area       (owed_area),
      .expect_area     (expect_area),
      .expect_count    (expect_count),
      .expect_unlabeled(expect_unlabeled),
      .done_area       (done_area),
      .queue_area      (queue_area),
      .queue_count     (queue_count),
      .rec_component   (rec_component),
      .rec_end         (rec_end),
      .rec_filtered    (rec_filtered)
  );

  // ===========================================================================
  // Records of the store
  // ===========================================================================
  // Lane 1 carries a done only beside one in lane 0, and a frame end goes
  // alone in lane 0
  always_comb begin
    if (rst_n && done_take[1]) begin
      p_done_lanes : assert (done_take[0] && !done_data[0].frame_end && !done_data[1].frame_end);
    end
  end

  // A label owed once gives one record, even with both lanes in one transfer
  for (genvar l = 0; l < DONE_LANES; l++) begin : g_done
    logic twice;

    assign twice = l == 1 && done_take[0] && !done_data[0].frame_end &&
        done_data[0].label == done_data[l].label;

    always_comb begin
      if (rst_n && done_take[l] && !done_data[l].frame_end) begin
        p_done_owed : assert (owed[done_data[l].label] && !twice);
        p_done_slot : assert (done_data[l].slot == owed_slot[done_data[l].label]);
        p_done_area_label :
        assert (SUM_W'(done_data[l].feat.area) == close_area[done_data[l].label]);
      end
    end
  end

  always_comb begin
    if (rst_n && done_take[0] && done_data[0].frame_end) begin
      p_done_all : assert (owed_here == '0);
      p_done_ended : assert (ended[done_data[0].slot]);
      p_done_unlabeled :
      assert (done_data[0].end_info.unlabeled == expect_unlabeled[done_data[0].slot]);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_ended
    always_comb begin
      if (rst_n) p_ended_pending : assert (!ended[s] || end_pending[s]);
    end
  end

  for (genvar l = 0; l < DONE_LANES; l++) begin : g_free
    always_comb begin
      if (rst_n && free_take[l]) p_free_recorded : assert (recorded[free_label[l]]);
    end
  end

  // ===========================================================================
  // Area sum
  // ===========================================================================
  // The pixels counted in a frame always equal the areas of its open labels,
  // of its closed labels that wait for their records and of its records.
  // The sums over labels are what make the per-slot sums inductive. They are
  // stated for one watched slot, chosen freely and then held, which states
  // them for every slot.
  logic [SUM_W-1:0] live_sum;
  logic [SUM_W-1:0] owed_sum;
  logic             ended_open;

  always_comb begin
    live_sum   = '0;
    owed_sum   = '0;
    ended_open = 1'b0;
    for (int l = 0; l < LABELS; l++) begin
      if (open[l] && frame[l] == watch) live_sum = live_sum + label_area[l];
      if (owed[l] && owed_slot[l] == watch) owed_sum = owed_sum + close_area[l];
      if (open[l] && frame[l] == watch && ended[watch]) ended_open = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      h_area_sum :
      assert ((ended[watch] ? expect_area[watch] : counted[watch]) ==
              live_area[watch] + owed_area[watch] + done_area[watch]);
      h_live_sum : assert (live_area[watch] == live_sum);
      h_owed_sum : assert (owed_area[watch] == owed_sum);
      h_ended_open : assert (!ended_open);
      h_ended_counted : assert (!ended[watch] || counted[watch] == '0);
    end
  end

  // The open labels are those of the stream rules
  always_comb begin
    if (rst_n) h_rules_open : assert (open == rules_open);
  end

  // A label waiting for its record or for its free is closed in the rules,
  // and never both
  always_comb begin
    if (rst_n) begin
      h_rules_closed : assert ((owed | recorded) == rules_closed);
      h_closed_open : assert ((rules_open & rules_closed) == '0);
      h_owed_recorded : assert ((owed & recorded) == '0);
    end
  end

  for (genvar l = 0; l < LABELS; l++) begin : g_label
    always_comb begin
      if (rst_n) h_rules_frame : assert (!open[l] || frame[l] == rules_frame[l]);
    end
  end

  // The frame's record areas then add up to its pixels
  always_comb begin
    if (rst_n && done_take[0] && done_data[0].frame_end && done_data[0].slot == watch) begin
      p_done_area : assert (done_area[done_data[0].slot] == expect_area[done_data[0].slot]);
    end
  end

  always_comb begin
    if (rst_n && rec_end) begin
      p_queue_area :
      assert (rec_filtered != '0 || queue_area[rec_data.slot] == expect_area[rec_data.slot]);
      p_queue_count :
      assert (queue_count[rec_data.slot] + TOTAL_W'(rec_filtered) == expect_count[rec_data.slot]);
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // Frames of at most 4 x 2 pixels with a merge, a close and a free of one
  // of their labels, counted as their frame-end records leave the queue. A
  // slot is named again only after that record, so the flags of a slot
  // belong to one frame.
  logic [LABELS-1:0][SLOT_W-1:0] frame_of;
  logic [LABELS-1:0][SLOT_W-1:0] frame_now;
  logic [ SLOTS-1:0]             merged_now;
  logic [ SLOTS-1:0]             merged_frame;
  logic [ SLOTS-1:0]             closed_frame;
  logic [ SLOTS-1:0]             freed_frame;
  logic [ SLOTS-1:0]             wide_frame;
  logic                          full_end;
  logic [       1:0]             ends_out;
  logic [       1:0]             full_out;

  always_comb begin
    frame_now = frame_of;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (featop_data.add_valid[i] && featop_data.add[i].fresh) begin
        frame_now[featop_data.add[i].label] = featop_data.add[i].slot;
      end
    end
    merged_now = merged_frame;
    for (int i = 0; i < FEAT_MERGE_LANES; i++) begin
      if (featop_data.merge_valid[i]) merged_now[frame_now[featop_data.merge[i].winner]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (featop_take) frame_of <= frame_now;
  end

  assign full_end = rec_end && merged_frame[rec_data.slot] && closed_frame[rec_data.slot] &&
      freed_frame[rec_data.slot] && !wide_frame[rec_data.slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merged_frame <= '0;
      closed_frame <= '0;
      freed_frame  <= '0;
      wide_frame   <= '0;
      ends_out     <= '0;
      full_out     <= '0;
    end else begin
      if (featop_take) begin
        merged_frame <= merged_now;
        for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
          if (featop_data.close_valid[i]) closed_frame[featop_data.close[i].slot] <= 1'b1;
        end
        for (int i = 0; i < FEAT_ADD_LANES; i++) begin
          if (featop_data.add_valid[i] && featop_data.add[i].x_end >= COL_W'(4)) begin
            wide_frame[featop_data.add[i].slot] <= 1'b1;
          end
        end
      end
      for (int l = 0; l < DONE_LANES; l++) begin
        if (free_take[l]) freed_frame[owed_slot[free_label[l]]] <= 1'b1;
      end
      if (rec_end) begin
        merged_frame[rec_data.slot] <= 1'b0;
        closed_frame[rec_data.slot] <= 1'b0;
        freed_frame[rec_data.slot]  <= 1'b0;
        wide_frame[rec_data.slot]   <= 1'b0;
        if (ends_out != 2'd3) ends_out <= ends_out + 1'b1;
        if (full_end && full_out != 2'd3) full_out <= full_out + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_merge : cover (featop_take && featop_data.merge_valid != '0);
      c_record : cover (rec_component);
      c_two_dones : cover (done_take == '1);
      c_free : cover (free_take != '0);
      c_frame_end : cover (rec_end && queue_count[rec_data.slot] > TOTAL_W'(1));
      c_frame_end_second : cover (rec_end && ends_out == 2'd1);
      c_frame_full : cover (full_end);
      c_two_frames_full : cover (full_end && full_out == 2'd1);
    end
  end

endmodule
