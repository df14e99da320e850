// =============================================================================
// usk_feat_prop.sv : one record per component and area-sum properties
// =============================================================================

module usk_feat_prop
  import usk_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         featop_take,
    input usk_featop_t                  featop_data,
    input logic                         done_take,
    input usk_done_t                    done_data,
    input logic                         rec_take,
    input usk_rec_entry_t               rec_data,
    input logic                         free_take,
    input logic           [LABEL_W-1:0] free_label
);

  localparam int unsigned SUM_W = F_AREA_W;
  localparam int unsigned TOTAL_W = LABEL_W + 8;

  logic [LABELS-1:0]              owed;
  logic [LABELS-1:0]              owed_here;
  logic [LABELS-1:0]              recorded;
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
  // Properties
  // ===========================================================================
  // The frame-end checks can be left out, so that a task can check the rest
  // past the first frame end
  always_comb begin
    if (rst_n && done_take && !done_data.frame_end) begin
      p_done_owed : assert (owed[done_data.label]);
    end
  end

`ifndef USK_FV_SKIP_FRAME_END
  always_comb begin
    if (rst_n && done_take && done_data.frame_end) begin
      p_done_all : assert (owed_here == '0);
      p_done_area : assert (done_area[done_data.slot] == expect_area[done_data.slot]);
      p_done_unlabeled : assert (done_data.end_info.unlabeled == expect_unlabeled[done_data.slot]);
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
`endif

  always_comb begin
    if (rst_n && free_take) p_free_recorded : assert (recorded[free_label]);
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // Frames whose stream carried a merge, counted as their frame-end records
  // leave the queue
  logic [LABELS-1:0][SLOT_W-1:0] frame_of;
  logic [LABELS-1:0][SLOT_W-1:0] frame_now;
  logic [ SLOTS-1:0]             merged_now;
  logic [ SLOTS-1:0]             merged_frame;
  logic [ SLOTS-1:0]             end_merged;
  logic [       1:0]             ends_out;
  logic [       1:0]             merged_out;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merged_frame <= '0;
      end_merged   <= '0;
      ends_out     <= '0;
      merged_out   <= '0;
    end else begin
      if (featop_take) begin
        merged_frame <= merged_now;
        if (featop_data.frame_end_valid) begin
          merged_frame[featop_data.frame_end.slot] <= 1'b0;
          end_merged[featop_data.frame_end.slot]   <= merged_now[featop_data.frame_end.slot];
        end
      end
      if (rec_end) begin
        if (ends_out != 2'd3) ends_out <= ends_out + 1'b1;
        if (end_merged[rec_data.slot] && merged_out != 2'd3) merged_out <= merged_out + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_merge : cover (featop_take && featop_data.merge_valid != '0);
      c_record : cover (rec_component);
      c_free : cover (free_take);
      c_frame_end : cover (rec_end && queue_count[rec_data.slot] > TOTAL_W'(1));
      c_frame_end_second : cover (rec_end && ends_out == 2'd1);
      c_two_frames_merged : cover (rec_end && end_merged[rec_data.slot] && merged_out == 2'd1);
    end
  end

endmodule
