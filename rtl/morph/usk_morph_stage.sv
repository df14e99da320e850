// =============================================================================
// usk_morph_stage.sv : one 3x3 erode, dilate or pass stage
// =============================================================================

module usk_morph_stage
  import usk_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input logic            clk,
    input logic            rst_n,
          usk_beat_if.dst  in,
          usk_beat_if.src  out,
          usk_slot_if.user slots
);

  localparam int unsigned TOP = 0;
  localparam int unsigned MID = 1;
  localparam int unsigned BOTTOM = 2;
  localparam int unsigned TAPS = 9;

  // Gray and per-beat bits ride along with the output row
  typedef struct packed {
    usk_pix4_t        gray;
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
  // Line buffer and column steps
  // ===========================================================================
  logic                    advance;
  logic                    step;
  logic                    emit;
  logic       [BEAT_W-1:0] emit_beat;
  logic                    emit_last;
  logic       [ LANES-1:0] column_upper;
  logic       [ LANES-1:0] column_center;
  logic       [ LANES-1:0] column_lower;
  logic       [ LANES-1:0] in_fg;
  beat_bits_t              column_bits;
  beat_bits_t              in_bits;
  logic                    column_upper_ok;
  logic                    column_center_ok;
  logic                    column_lower_ok;
  usk_beat_t               out_row;
  logic                    row_start;
  logic       [SLOT_W-1:0] row_start_slot;

  // Foreground outside the frame is dropped before it can reach a neighbor
  assign in_fg            = held_beat.fg & held_beat.in_frame & {LANES{!held_beat.flush}};
  assign in_bits.gray     = held_beat.gray;
  assign in_bits.in_frame = held_beat.in_frame;
  assign in_bits.trunc    = held_beat.trunc;

  usk_row_window #(
      .PIXEL_W(1),
      .EXTRA_W($bits(beat_bits_t))
  ) u_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (held_valid),
      .in_ready        (held_ready),
      .in_beat         (held_beat),
      .in_pixels       (in_fg),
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
  // Latched as each output row starts, from that row's own slot
  usk_morph_cfg_t config_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_row <= '{mode: MORPH_PASS, mask: '0};
    end else if (row_start) begin
      config_row <= slots.info[row_start_slot].ctx.morph[STAGE];
    end
  end

  // ===========================================================================
  // Window stage
  // ===========================================================================
  // Rows and columns outside the frame load as background. The column left
  // of a row's first beat is the previous row's last step, which always lies
  // past that row's end, so it needs no clamp of its own.
  logic           [2:0][2:0][LANES-1:0] columns;
  usk_morph_cfg_t                       config_window;
  beat_bits_t                           next_bits;
  usk_beat_t                            window_beat;
  logic                                 window_valid;
  logic                                 out_valid;
  usk_beat_t                            out_beat;

  assign advance = !out_valid || out.ready;

  always_ff @(posedge clk) begin
    if (step) begin
      columns[0]             <= columns[1];
      columns[1]             <= columns[2];
      columns[2][TOP]        <= column_upper_ok ? column_upper : '0;
      columns[2][MID]        <= column_center_ok ? column_center : '0;
      columns[2][BOTTOM]     <= column_lower_ok ? column_lower : '0;
      config_window          <= config_row;
      next_bits              <= column_bits;

      window_beat            <= out_row;
      window_beat.gray       <= next_bits.gray;
      window_beat.fg         <= '0;
      window_beat.in_frame   <= next_bits.in_frame;
      window_beat.trunc      <= next_bits.trunc;
      window_beat.beat       <= emit_beat;
      window_beat.first_beat <= (emit_beat == '0);
      window_beat.last_beat  <= emit_last;
    end
  end

  // ===========================================================================
  // Erode, dilate or pass
  // ===========================================================================
  logic [LANES-1:0] result;

  always_comb begin
    logic [TAPS-1:0] taps;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int row = 0; row < 3; row++) begin
        if (lane != 0) taps[3*row] = columns[1][row][lane-1];
        else taps[3*row] = columns[0][row][LANES-1];
        taps[3*row+1] = columns[1][row][lane];
        if (lane != LANES - 1) taps[3*row+2] = columns[1][row][lane+1];
        else taps[3*row+2] = columns[2][row][0];
      end
      case (config_window.mode)
        MORPH_ERODE:  result[lane] = &(taps | ~config_window.mask);
        MORPH_DILATE: result[lane] = |(taps & config_window.mask);
        default:      result[lane] = taps[4];
      endcase
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid <= 1'b0;
      out_valid    <= 1'b0;
    end else if (advance) begin
      window_valid <= step && emit;
      out_valid    <= window_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_beat    <= window_beat;
      out_beat.fg <= result & window_beat.in_frame;
    end
  end

  assign out.valid = out_valid;
  assign out.data  = out_beat;

endmodule
