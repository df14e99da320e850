// =============================================================================
// usk_dma_resp.sv : write response tracking per camera ID
// =============================================================================

module usk_dma_resp
  import usk_pkg::*;
#(
    parameter int unsigned OUTSTANDING         = 16,
    parameter int unsigned RELABEL_OUTSTANDING = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic              track_valid,
    input  logic [ CAM_W-1:0] track_cam,
    input  logic [SLOT_W-1:0] track_slot,
    output logic              track_room,

    input  logic [AXI_ID_W-1:0] bid,
    input  logic [         1:0] bresp,
    input  logic                bvalid,
    output logic                bready,

    output logic              done_valid,
    output logic [ CAM_W-1:0] done_cam,
    output logic [SLOT_W-1:0] done_slot,
    output logic [       1:0] done_resp,

    input  logic       relabel_issue,
    output logic       relabel_valid,
    output logic [1:0] relabel_resp,

    input  logic     event_busy,
    output logic     stray_valid,
    output usk_err_t stray_event
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned LEVEL_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned RELABEL_LEVEL_W = $clog2(RELABEL_OUTSTANDING + 1);

  // ===========================================================================
  // Response capture
  // ===========================================================================
  // Only a response that may log an error holds bready low, for one cycle,
  // so that the error event always has room.
  logic                resp_valid;
  logic [AXI_ID_W-1:0] resp_id;
  logic [         1:0] resp_code;
  logic                resp_known;
  logic                resp_stray;
  logic                resp_relabel;

  assign bready = rst_n && !event_busy && !(resp_valid && (resp_code[1] || resp_stray));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid <= 1'b0;
    end else begin
      resp_valid <= bvalid && bready;
    end
  end

  always_ff @(posedge clk) begin
    if (bvalid && bready) begin
      resp_id   <= bid;
      resp_code <= bresp;
    end
  end

  // ===========================================================================
  // Outstanding bursts per camera
  // ===========================================================================
  // Responses of one ID return in issue order, so each camera keeps a FIFO of
  // the frame slots of its bursts.
  logic [CAMERAS-1:0]              track_push;
  logic [CAMERAS-1:0]              track_any;
  logic [CAMERAS-1:0]              track_pop;
  logic [CAMERAS-1:0][ SLOT_W-1:0] track_head;
  // The in-flight count keeps room, so the FIFO levels are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CAMERAS-1:0]              track_in_ready;
  logic [CAMERAS-1:0][LEVEL_W-1:0] track_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEVEL_W-1:0]              inflight;

  for (genvar c = 0; c < CAMERAS; c++) begin : g_track
    assign track_push[c] = track_valid && track_cam == CAM_W'(c);
    assign track_pop[c]  = resp_valid && !resp_stray && resp_id == AXI_ID_W'(c);

    usk_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(OUTSTANDING)
    ) u_track (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (track_push[c]),
        .in_ready (track_in_ready[c]),
        .in_data  (track_slot),
        .out_valid(track_any[c]),
        .out_ready(track_pop[c]),
        .out_data (track_head[c]),
        .count    (track_count[c])
    );
  end

  // Final-image bursts only need a count, because their responses carry no
  // frame
  logic [RELABEL_LEVEL_W-1:0] relabel_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      relabel_open <= '0;
    end else begin
      relabel_open <= relabel_open + RELABEL_LEVEL_W'(relabel_issue) -
          RELABEL_LEVEL_W'(relabel_valid);
    end
  end

  assign resp_relabel = RELABEL && resp_id == RELABEL_ID;
  assign resp_known = resp_id < AXI_ID_W'(CAMERAS);
  assign resp_stray = resp_relabel ? relabel_open == '0 :
      (!resp_known || !track_any[CAM_W'(resp_id)]);
  assign track_room = inflight < LEVEL_W'(OUTSTANDING);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + LEVEL_W'(track_valid) -
          LEVEL_W'(resp_valid && !resp_stray && !resp_relabel);
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  assign done_valid    = resp_valid && !resp_stray && !resp_relabel;
  assign relabel_valid = resp_valid && !resp_stray && resp_relabel;
  assign relabel_resp  = resp_code;
  assign done_cam      = CAM_W'(resp_id);
  assign done_slot     = track_head[CAM_W'(resp_id)];
  assign done_resp     = resp_code;

  // The ID of a stray response is logged, with no frame behind it
  always_comb begin
    stray_valid        = resp_valid && resp_stray;
    stray_event.code   = ERR_STRAY_RESP;
    stray_event.cam    = CAM_W'(resp_id);
    stray_event.seq    = '0;
    stray_event.detail = 16'(resp_id);
  end

endmodule
