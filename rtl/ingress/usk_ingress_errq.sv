// =============================================================================
// usk_ingress_errq.sv : merge of ingress error events
// =============================================================================

module usk_ingress_errq
  import usk_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   event_valid,
    input usk_err_t                               event_data,
    input logic          [CAMERAS-1:0]            no_sof,
    input logic          [CAMERAS-1:0]            extra,
    input logic          [CAMERAS-1:0][SEQ_W-1:0] cam_seq,
          usk_err_if.src                          err
);

  // ===========================================================================
  // Frame events
  // ===========================================================================
  // The log port always takes a frame event in the cycle after it is raised,
  // so one register holds it and the frame arbiter never waits.
  logic     frame_valid;
  usk_err_t frame_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_valid <= 1'b0;
    end else begin
      frame_valid <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid) frame_event <= event_data;
  end

  // ===========================================================================
  // Stray-beat events
  // ===========================================================================
  // A repeat while one is pending merges with it, as both stand for one run
  // of dropped beats.
  logic [CAMERAS-1:0] pend_no_sof;
  logic [CAMERAS-1:0] pend_extra;
  logic               pick_valid;
  logic [  CAM_W-1:0] pick_cam;
  logic               pick_extra;

  always_comb begin
    pick_valid = 1'b0;
    pick_cam   = '0;
    pick_extra = 1'b0;
    for (int c = CAMERAS - 1; c >= 0; c--) begin
      if (pend_extra[c]) begin
        pick_valid = 1'b1;
        pick_cam   = CAM_W'(c);
        pick_extra = 1'b1;
      end
    end
    for (int c = CAMERAS - 1; c >= 0; c--) begin
      if (pend_no_sof[c]) begin
        pick_valid = 1'b1;
        pick_cam   = CAM_W'(c);
        pick_extra = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_no_sof <= '0;
      pend_extra  <= '0;
    end else begin
      for (int c = 0; c < CAMERAS; c++) begin
        if (no_sof[c]) pend_no_sof[c] <= 1'b1;
        else if (!frame_valid && pick_valid && !pick_extra && pick_cam == CAM_W'(c))
          pend_no_sof[c] <= 1'b0;
        if (extra[c]) pend_extra[c] <= 1'b1;
        else if (!frame_valid && pick_valid && pick_extra && pick_cam == CAM_W'(c))
          pend_extra[c] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Log port
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
      err.err   <= '0;
    end else begin
      err.valid <= frame_valid | pick_valid;
      if (frame_valid) begin
        err.err <= frame_event;
      end else begin
        err.err.code   <= pick_extra ? ERR_EXTRA_LINE : ERR_NO_SOF;
        err.err.cam    <= pick_cam;
        err.err.seq    <= cam_seq[pick_cam];
        err.err.detail <= '0;
      end
    end
  end

endmodule
