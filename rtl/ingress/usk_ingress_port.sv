// =============================================================================
// usk_ingress_port.sv : camera input gate, buffer and stray-beat drop
// =============================================================================

module usk_ingress_port
  import usk_pkg::*;
  import usk_ingress_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       enable,
    input  logic                       tvalid,
    output logic                       tready,
    input  logic          [AXIS_W-1:0] tdata,
    input  logic                       tuser,
    input  logic                       tlast,
    input  logic                       granted,
    output logic                       head_valid,
    output usk_cam_beat_t              head,
    input  logic                       head_pop,
    input  logic                       mode_valid,
    input  usk_drop_e                  mode,
    output logic                       err_no_sof,
    output logic                       err_extra
);

  localparam int unsigned FILL_W = $clog2(PORT_DEPTH + 1);
  localparam logic [FILL_W-1:0] BUF_FULL = FILL_W'(PORT_DEPTH);

  // ===========================================================================
  // Input gate
  // ===========================================================================
  logic                       live;
  logic                       take;
  logic                       sof_seen;
  logic                       in_logged;
  logic                       accept;
  logic                       keep;
  logic                       stray_input;
  logic          [FILL_W-1:0] buf_count;
  usk_cam_beat_t              in_beat;

  // TREADY comes from the registered fill level, not from the pop path, so it
  // is a flop output. A start of frame samples the enable, so enabling or
  // disabling takes effect at a frame boundary.
  assign tready       = rst_n & live & (buf_count != BUF_FULL);
  assign accept       = tvalid & tready;
  assign keep         = accept & (tuser ? enable : take);

  // Only beats before the first start of frame are stray here. The rest of
  // a frame that started while disabled is dropped without a log entry, even
  // if the enable is set in the middle of it.
  assign stray_input  = accept & ~tuser & ~sof_seen & enable;

  assign in_beat.sof  = tuser;
  assign in_beat.eol  = tlast;
  assign in_beat.data = tdata;

  always_ff @(posedge clk) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take      <= 1'b0;
      sof_seen  <= 1'b0;
      in_logged <= 1'b0;
    end else if (accept && tuser) begin
      take      <= enable;
      sof_seen  <= 1'b1;
      in_logged <= 1'b0;
    end else if (stray_input) begin
      in_logged <= 1'b1;
    end
  end

  // ===========================================================================
  // Input buffer
  // ===========================================================================
  logic buf_out_ready;
  // in_ready equals the fill-level test once live is set
  /* verilator lint_off UNUSEDSIGNAL */
  logic buf_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_fifo #(
      .WIDTH($bits(usk_cam_beat_t)),
      .DEPTH(PORT_DEPTH)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (keep),
      .in_ready (buf_in_ready),
      .in_data  (in_beat),
      .out_valid(head_valid),
      .out_ready(buf_out_ready),
      .out_data (head),
      .count    (buf_count)
  );

  // ===========================================================================
  // Stray beats
  // ===========================================================================
  usk_drop_e drop_mode;
  logic      head_logged;
  logic      stray;

  assign stray         = head_valid & ~head.sof & ~granted;
  assign buf_out_ready = granted ? head_pop : stray;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_mode   <= DROP_HUNT;
      head_logged <= 1'b0;
    end else if (mode_valid) begin
      drop_mode   <= mode;
      head_logged <= 1'b0;
    end else if (head_valid && head.sof) begin
      head_logged <= 1'b0;
    end else if (stray) begin
      head_logged <= 1'b1;
    end
  end

  assign err_no_sof = (stray & ~head_logged & (drop_mode == DROP_HUNT)) |
      (stray_input & ~in_logged);
  assign err_extra = stray & ~head_logged & (drop_mode == DROP_TAIL);

endmodule
