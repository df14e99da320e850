// =============================================================================
// usk_feat_formal_chk.sv : one record per component and area-sum checks
// =============================================================================

module usk_feat_formal_chk
  import usk_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         featop_valid,
    input logic                         featop_ready,
    input usk_featop_t                  featop_data,
    input logic                         done_take,
    input usk_done_t                    done_data,
    input logic                         rec_take,
    input usk_rec_entry_t               rec_data,
    input logic                         free_valid,
    input logic                         free_ready,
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
  logic                           featop_take;
  logic                           free_take;

  assign featop_take = featop_valid && featop_ready;
  assign free_take   = free_valid && free_ready;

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
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  p_done_all :
  assert property (done_take && done_data.frame_end |-> owed_here == '0)
  else $error("usk_feat: frame end before the records of its closed components");

  p_done_area :
  assert property (done_take && done_data.frame_end |->
                   done_area[done_data.slot] == expect_area[done_data.slot])
  else $error("usk_feat: record areas differ from the run areas");

  p_done_unlabeled :
  assert property (done_take && done_data.frame_end |->
                   done_data.end_info.unlabeled == expect_unlabeled[done_data.slot])
  else $error("usk_feat: unlabeled count changed on the way");

  p_done_owed :
  assert property (done_take && !done_data.frame_end |-> owed[done_data.label])
  else $error("usk_feat: record without a close, or a second record");

  p_queue_area :
  assert property (rec_end && rec_filtered == '0 |->
                   queue_area[rec_data.slot] == expect_area[rec_data.slot])
  else $error("usk_feat: queued record areas differ from the run areas");

  p_queue_count :
  assert property (rec_end |-> queue_count[rec_data.slot] + TOTAL_W'(rec_filtered) ==
                   expect_count[rec_data.slot])
  else $error("usk_feat: queued and filtered records differ from the closes");

  p_free_recorded :
  assert property (free_take |-> recorded[free_label])
  else $error("usk_feat: label freed before its record");

endmodule
