// =============================================================================
// usk_ingress_inject.sv : row sequencer with flush row injection
// =============================================================================

module usk_ingress_inject
  import usk_pkg::*;
  import usk_ingress_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_valid,
    output logic            in_ready,
    input  usk_ebeat_t      in_beat,
           usk_slot_if.user slots,
    output logic            out_valid,
    input  logic            out_ready,
    output usk_beat_t       out_beat
);

  typedef enum logic [2:0] {
    I_BOUND,
    I_CHECK,
    I_GAP,
    I_FRAME,
    I_FLUSH
  } state_e;

  localparam int unsigned FLUSH_W = $clog2(FLUSH_ROWS + 1);

  state_e               state;
  logic   [FLUSH_W-1:0] flush_left;
  logic   [ BEAT_W-1:0] beat;
  logic   [  ROW_W-1:0] row;
  logic   [ BEAT_W-1:0] newest_last;
  logic   [ SLOT_W-1:0] newest_slot;
  logic   [ BEAT_W-1:0] gap;

  // ===========================================================================
  // Beat selection
  // ===========================================================================
  logic                 take;
  logic                 make;
  logic                 send;
  logic                 sent_last;

  assign take      = in_valid & ((state == I_FRAME) | (state == I_BOUND & !WIDTH_HOLD));
  assign make      = (state == I_FLUSH) | (state == I_BOUND & ~in_valid & (flush_left != '0));
  assign send      = (take | make) & out_ready;
  assign in_ready  = (state == I_FRAME | (state == I_BOUND & !WIDTH_HOLD)) & out_ready;
  assign out_valid = take | make;
  assign sent_last = take ? in_beat.row_end : (beat == newest_last);

  always_comb begin
    out_beat            = '0;
    out_beat.beat       = beat;
    out_beat.first_beat = (beat == '0);
    out_beat.last_beat  = sent_last;
    if (take) begin
      out_beat.gray      = in_beat.gray;
      out_beat.in_frame  = in_beat.in_frame;
      out_beat.slot      = in_beat.slot;
      out_beat.first_row = in_beat.first_row;
      out_beat.last_row  = in_beat.last_row;
      out_beat.trunc     = in_beat.trunc;
      out_beat.row       = in_beat.first_row ? '0 : (beat == '0 ? row + 1'b1 : row);
    end else begin
      out_beat.slot  = newest_slot;
      out_beat.flush = 1'b1;
      out_beat.row   = (beat == '0) ? row + 1'b1 : row;
    end
  end

  // ===========================================================================
  // Row sequence
  // ===========================================================================
  logic [BEAT_W-1:0] head_last;

  assign head_last = last_beat_of(slots.info[in_beat.slot].ctx.width);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= I_BOUND;
      flush_left  <= '0;
      beat        <= '0;
      row         <= '0;
      newest_last <= '0;
      newest_slot <= '0;
      gap         <= '0;
    end else begin
      // Narrower frame after a wider row
      if (state == I_BOUND && in_valid && WIDTH_HOLD) begin
        state <= I_CHECK;
      end
      if (state == I_CHECK) begin
        gap   <= newest_last - head_last;
        state <= (newest_last > head_last) ? I_GAP : I_FRAME;
      end
      if (state == I_GAP && out_ready) begin
        gap <= gap - 1'b1;
        if (gap == BEAT_W'(1)) state <= I_FRAME;
      end

      // An offered row is kept until its first beat is taken, as the choice
      // must not change under backpressure
      if (state == I_BOUND && make) state <= I_FLUSH;
      if (state == I_BOUND && take) state <= I_FRAME;

      if (send) begin
        beat <= sent_last ? '0 : beat + 1'b1;
        if (beat == '0) row <= out_beat.row;
      end

      if (send && take) begin
        newest_slot <= in_beat.slot;
        if (in_beat.row_end) newest_last <= beat;
        if (in_beat.row_end && in_beat.last_row) begin
          state      <= I_BOUND;
          flush_left <= FLUSH_W'(FLUSH_ROWS);
        end else begin
          state <= I_FRAME;
        end
      end

      if (send && make) begin
        if (sent_last) begin
          state      <= I_BOUND;
          flush_left <= flush_left - 1'b1;
        end else begin
          state <= I_FLUSH;
        end
      end
    end
  end

endmodule
