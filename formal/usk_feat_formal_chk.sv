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
  // Every port of the tracking model has a namesake here
  usk_feat_track #(
      .SUM_W  (SUM_W),
      .TOTAL_W(TOTAL_W)
  ) u_track (.*);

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

  // The completion offers only closed labels, as the labeling proof assumes
  logic                        hold_ok;
  logic [  FEAT_ADD_LANES-1:0] add_ok;
  logic [FEAT_MERGE_LANES-1:0] merge_ok;
  logic [FEAT_CLOSE_LANES-1:0] close_ok;
  logic                        end_ok;
  logic                        clean;
  logic                        free_ok;

  usk_feat_rules u_rules (
      .clk         (clk),
      .rst_n       (rst_n),
      .featop_valid(featop_valid),
      .featop_ready(featop_ready),
      .featop_data (featop_data),
      .free_take   (free_take),
      .free_label  (free_label),
      .hold_ok     (hold_ok),
      .add_ok      (add_ok),
      .merge_ok    (merge_ok),
      .close_ok    (close_ok),
      .end_ok      (end_ok),
      .clean       (clean),
      .free_ok     (free_ok)
  );

  p_free_closed :
  assert property (free_valid |-> free_ok)
  else $error("usk_feat: completion offers a label that is not closed");

endmodule
