// =============================================================================
// usk_gray_stage.sv : 3x3 smoothing, Sobel, maximum and minimum
// =============================================================================

module usk_gray_stage
  import usk_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          usk_beat_if.dst  in,
          usk_gray_if.src  out,
          usk_slot_if.user slots
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned KERNEL_STAGES = 4;
  localparam int unsigned STAGES = KERNEL_STAGES + 1;
  localparam int unsigned EXTRA_W = LANES + 1;

  typedef struct packed {
    logic [LANES-1:0] in_frame;
    logic             trunc;
  } beat_bits_t;

  // ===========================================================================
  // Input buffer
  // ===========================================================================
  logic      held_valid;
  logic      held_ready;
  usk_beat_t held_beat;

  usk_skid #(
      .WIDTH($bits(usk_beat_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in.valid),
      .in_ready (in.ready),
      .in_data  (in.data),
      .out_valid(held_valid),
      .out_ready(held_ready),
      .out_data (held_beat)
  );

  // ===========================================================================
  // Line buffers and column steps
  // ===========================================================================
  logic                    advance;
  logic                    step;
  logic                    emit;
  logic       [BEAT_W-1:0] emit_beat;
  logic                    emit_last;
  usk_pix4_t               column_upper;
  usk_pix4_t               column_center;
  usk_pix4_t               column_lower;
  beat_bits_t              column_bits;
  beat_bits_t              in_bits;
  logic                    column_upper_ok;
  // Columns past the output row are never read, as the clamp replaces them
  // verilator lint_off UNUSEDSIGNAL
  logic                    column_center_ok;
  // verilator lint_on UNUSEDSIGNAL
  logic                    column_lower_ok;
  usk_beat_t               out_row;
  logic                    row_start;
  logic       [SLOT_W-1:0] row_start_slot;

  assign in_bits.in_frame = held_beat.in_frame;
  assign in_bits.trunc    = held_beat.trunc;

  usk_row_window #(
      .PIXEL_W(PIX_W),
      .EXTRA_W(EXTRA_W)
  ) u_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (held_valid),
      .in_ready        (held_ready),
      .in_beat         (held_beat),
      .in_pixels       (held_beat.gray),
      .in_extra        (in_bits),
      .advance         (advance),
      .step            (step),
      .emit            (emit),
      .emit_beat       (emit_beat),
      .emit_last       (emit_last),
      .column_upper    (column_upper),
      .column_center   (column_center),
      .column_lower    (column_lower),
      .column_extra    (column_bits),
      .column_upper_ok (column_upper_ok),
      .column_center_ok(column_center_ok),
      .column_lower_ok (column_lower_ok),
      .out_row         (out_row),
      .row_start       (row_start),
      .row_start_slot  (row_start_slot)
  );

  // ===========================================================================
  // Output row parameters
  // ===========================================================================
  // Latched as each output row starts, from that row's own slot. Only the
  // width and Sobel shift are read here.
  // verilator lint_off UNUSEDSIGNAL
  usk_ctx_t              start_ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic     [       1:0] sobel_shift;
  logic     [LANE_W-1:0] last_lane;

  assign start_ctx = slots.info[row_start_slot].ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sobel_shift <= '0;
      last_lane   <= '0;
    end else if (row_start) begin
      sobel_shift <= start_ctx.sobel_shift;
      last_lane   <= LANE_W'(start_ctx.width - 1'b1);
    end
  end

  // ===========================================================================
  // Window stage
  // ===========================================================================
  logic       [       STAGES-1:0]                      stage_valid;
  usk_beat_t                                           window_beat;
  usk_beat_t  [KERNEL_STAGES-1:0]                      kernel_beat;
  logic                                                out_ready_skid;
  beat_bits_t                                          next_bits;
  logic       [              1:0]                      window_shift;
  logic       [        LANES-1:0][2:0][2:0][PIX_W-1:0] window;
  usk_pix4_t                                           center_raw;

  assign advance = !stage_valid[STAGES-1] || out_ready_skid;

  always_ff @(posedge clk) begin
    if (step) begin
      next_bits              <= column_bits;
      window_shift           <= sobel_shift;

      window_beat            <= out_row;
      window_beat.fg         <= '0;
      window_beat.in_frame   <= next_bits.in_frame;
      window_beat.trunc      <= next_bits.trunc;
      window_beat.beat       <= emit_beat;
      window_beat.first_beat <= (emit_beat == '0);
      window_beat.last_beat  <= emit_last;
    end
  end

  usk_gray_window u_window (
      .clk       (clk),
      .load      (step),
      .upper     (column_upper),
      .center    (column_center),
      .lower     (column_lower),
      .upper_ok  (column_upper_ok),
      .lower_ok  (column_lower_ok),
      .left_edge (emit_beat == '0),
      .right_edge(emit_last),
      .last_lane (last_lane),
      .window    (window),
      .center_raw(center_raw)
  );

  // ===========================================================================
  // Kernels
  // ===========================================================================
  usk_pix4_t smooth;
  usk_pix4_t sobel;
  usk_pix4_t maximum;
  usk_pix4_t minimum;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    usk_gray_filter u_filter (
        .clk   (clk),
        .enable(advance),
        .window(window[lane]),
        .shift (window_shift),
        .smooth(smooth[lane]),
        .sobel (sobel[lane])
    );

    usk_gray_extreme u_extreme (
        .clk    (clk),
        .enable (advance),
        .window (window[lane]),
        .maximum(maximum[lane]),
        .minimum(minimum[lane])
    );
  end

  // ===========================================================================
  // Beat pipeline
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[STAGES-2:0], step && emit};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      kernel_beat[0]      <= window_beat;
      kernel_beat[0].gray <= center_raw;
      for (int stage = 1; stage < KERNEL_STAGES; stage++) begin
        kernel_beat[stage] <= kernel_beat[stage-1];
      end
    end
  end

  // ===========================================================================
  // Output buffer
  // ===========================================================================
  // Pixels outside the frame leave with zero derived values
  usk_gray_beat_t result;

  always_comb begin
    result.base = kernel_beat[KERNEL_STAGES-1];
    for (int lane = 0; lane < LANES; lane++) begin
      if (result.base.in_frame[lane]) begin
        result.derived[SRC_SMOOTH-1][lane] = smooth[lane];
        result.derived[SRC_SOBEL-1][lane]  = sobel[lane];
        result.derived[SRC_MAX-1][lane]    = maximum[lane];
        result.derived[SRC_MIN-1][lane]    = minimum[lane];
      end else begin
        for (int source = 0; source < SOURCES - 1; source++) result.derived[source][lane] = '0;
      end
    end
  end

  usk_skid #(
      .WIDTH($bits(usk_gray_beat_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid[STAGES-1]),
      .in_ready (out_ready_skid),
      .in_data  (result),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (out.data)
  );

endmodule
