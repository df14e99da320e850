// =============================================================================
// usk_record_dma_formal_chk.sv : ring head and slot release checks
// =============================================================================

module usk_record_dma_formal_chk
  import usk_pkg::*;
#(
    parameter int unsigned RING_SLOTS = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rec_valid,
    input logic                         rec_ready,
    input usk_rec_entry_t               rec_data,
    input usk_cam_cfg_t   [CAMERAS-1:0] cam_cfg,
    input logic                         issue_valid,
    input logic           [  CAM_W-1:0] issue_cam,
    input logic           [ RING_W-1:0] issue_index,
    input usk_cam_stat_t  [CAMERAS-1:0] cam_stat,
    input logic                         release_valid,
    input logic           [ SLOT_W-1:0] release_slot
);

  logic               settled;
  logic [CAMERAS-1:0] moved;
  logic [CAMERAS-1:0] on_boundary;
  logic [  SLOTS-1:0] end_open;

  // ===========================================================================
  // Reference boundaries and releases
  // ===========================================================================
  usk_record_dma_track #(
      .RING_SLOTS(RING_SLOTS)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (rec_valid),
      .rec_ready    (rec_ready),
      .rec_data     (rec_data),
      .cam_cfg      (cam_cfg),
      .issue_valid  (issue_valid),
      .issue_cam    (issue_cam),
      .issue_index  (issue_index),
      .cam_stat     (cam_stat),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .settled      (settled),
      .moved        (moved),
      .on_boundary  (on_boundary),
      .end_open     (end_open)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  for (genvar c = 0; c < CAMERAS; c++) begin : g_camera
    p_head_boundary :
    assert property (settled && moved[c] |-> on_boundary[c])
    else $error("usk_record_dma: head published off a frame boundary");
  end

  p_release_once :
  assert property (release_valid |-> end_open[release_slot])
  else $error("usk_record_dma: slot released without a frame-end entry");

endmodule
