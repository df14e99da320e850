// =============================================================================
// usk_row_window.sv : line buffer and column stepper for 3x3 stages
// =============================================================================

module usk_row_window
  import usk_pkg::*;
#(
    parameter int unsigned PIXEL_W = 12,
    parameter int unsigned EXTRA_W = 5
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    output logic                          in_ready,
    input  usk_beat_t                     in_beat,
    input  logic      [LANES*PIXEL_W-1:0] in_pixels,
    input  logic      [      EXTRA_W-1:0] in_extra,
    input  logic                          advance,
    output logic                          step,
    output logic                          emit,
    output logic      [       BEAT_W-1:0] emit_beat,
    output logic                          emit_last,
    output logic      [LANES*PIXEL_W-1:0] column_upper,
    output logic      [LANES*PIXEL_W-1:0] column_center,
    output logic      [LANES*PIXEL_W-1:0] column_lower,
    output logic      [      EXTRA_W-1:0] column_extra,
    output logic                          column_upper_ok,
    output logic                          column_center_ok,
    output logic                          column_lower_ok,
    output usk_beat_t                     out_row,
    output logic                          row_start,
    output logic      [       SLOT_W-1:0] row_start_slot
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // A word holds one beat of the row above the output row, one beat of the
  // output row and the output row's own per-beat bits.
  localparam int unsigned ROW_BITS = LANES * PIXEL_W;
  localparam int unsigned WORD_W = 2 * ROW_BITS + EXTRA_W;
  localparam int unsigned BANK_DEPTH = LINE_BEATS / 2;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned STEP_W = BEAT_W + 1;
  localparam int unsigned HEAD_WORDS = 2;

  typedef struct packed {
    logic [ROW_BITS-1:0] upper;
    logic [ROW_BITS-1:0] center;
    logic [EXTRA_W-1:0]  extra;
  } word_t;

  // ===========================================================================
  // Row state
  // ===========================================================================
  // Position flags are kept in registers and moved with the column, so the
  // step decision needs no adder or magnitude compare.
  logic      [STEP_W-1:0] column;
  logic      [STEP_W-1:0] read_column;
  logic      [BEAT_W-1:0] prev_column;
  logic                   in_done;
  logic      [BEAT_W-1:0] in_last;
  logic      [BEAT_W-1:0] out_last;
  logic                   center_open;
  logic                   read_open;
  logic                   emit_open;
  usk_beat_t              in_row_q;
  usk_beat_t              out_row_q;

  logic                   taking;
  logic                   past_head;
  logic                   conflict;
  logic                   step_ok;
  logic                   last_step;
  logic                   use_fetch;
  logic      [BEAT_W-1:0] next_last;

  assign taking    = !in_done;
  assign past_head = |column[STEP_W-1:1];
  assign step_ok   = taking ? in_valid : emit_open;
  assign last_step = (taking ? in_beat.last_beat : 1'b1) && !center_open;
  assign use_fetch = center_open && past_head;
  assign next_last = taking ? BEAT_W'(column) : in_last;

  // ===========================================================================
  // Bank interlock
  // ===========================================================================
  // Reads run two words ahead of the write-back, so within a row the two
  // always fall in different parity banks. The only meeting is the first
  // read of a row against the last write of a wider row before it, which
  // costs one cycle.
  logic               write_valid;
  logic  [BEAT_W-1:0] write_word;
  word_t              write_data;

  assign conflict = read_open && write_valid && (write_word[0] == read_column[0]);
  assign step     = advance && step_ok && !conflict;
  assign in_ready = advance && taking && !conflict;

  // ===========================================================================
  // Column data
  // ===========================================================================
  word_t [HEAD_WORDS-1:0] head;
  word_t [           1:0] fetch;
  logic  [           1:0] fetch_count;
  word_t                  word_now;
  word_t                  word_new;

  assign word_now        = past_head ? fetch[0] : head[column[0]];

  assign word_new.upper  = word_now.center;
  assign word_new.center = in_pixels;
  assign word_new.extra  = in_extra;

  assign column_upper    = word_now.upper;
  assign column_center   = word_now.center;
  assign column_extra    = word_now.extra;
  assign column_lower    = in_pixels;

  // The row below is the input row only inside one frame
  logic below_same_frame;

  assign below_same_frame = !in_beat.first_row && !in_beat.flush && !out_row_q.last_row;

  assign column_center_ok = center_open;
  assign column_upper_ok  = center_open && !out_row_q.first_row && !out_row_q.flush;
  assign column_lower_ok  = center_open && taking && below_same_frame && !out_row_q.flush;

  assign emit             = emit_open;
  assign emit_beat        = prev_column;
  assign emit_last        = emit_open && !center_open;
  assign out_row          = out_row_q;

  assign row_start        = step && last_step;
  assign row_start_slot   = taking ? in_beat.slot : in_row_q.slot;

  // ===========================================================================
  // Step sequence
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column      <= '0;
      read_column <= STEP_W'(HEAD_WORDS);
      prev_column <= '1;
      in_done     <= 1'b0;
      in_last     <= '0;
      out_last    <= '0;
      center_open <= 1'b0;
      read_open   <= 1'b0;
      emit_open   <= 1'b0;
    end else if (step) begin
      if (last_step) begin
        column      <= '0;
        read_column <= STEP_W'(HEAD_WORDS);
        prev_column <= '1;
        in_done     <= 1'b0;
        out_last    <= next_last;
        center_open <= 1'b1;
        read_open   <= (next_last >= BEAT_W'(HEAD_WORDS));
        emit_open   <= 1'b0;
      end else begin
        column      <= column + 1'b1;
        read_column <= read_column + 1'b1;
        prev_column <= BEAT_W'(column);
        center_open <= center_open && (BEAT_W'(column) != out_last);
        read_open   <= read_open && (BEAT_W'(read_column) != out_last);
        emit_open   <= center_open;
        if (taking && in_beat.last_beat) begin
          in_done <= 1'b1;
          in_last <= BEAT_W'(column);
        end
      end
    end
  end

  // Row fields repeat on every beat, so any taken beat will do
  always_ff @(posedge clk) begin
    if (step && taking) in_row_q <= in_beat;
    if (row_start) out_row_q <= taking ? in_beat : in_row_q;
  end

  // ===========================================================================
  // First two words
  // ===========================================================================
  // The first two words of a row live in flops, because the read-ahead of
  // the next row would otherwise meet the write-back of this one.
  always_ff @(posedge clk) begin
    if (step && taking && !past_head) head[column[0]] <= word_new;
  end

  // ===========================================================================
  // Line buffer banks
  // ===========================================================================
  logic  [1:0]              bank_en;
  logic  [1:0]              bank_we;
  logic  [1:0][BANK_AW-1:0] bank_addr;
  word_t [1:0]              bank_rdata;
  logic                     read_valid;
  logic                     read_bank;
  logic                     read_now;

  assign read_now = step && read_open;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_en[bank]   = 1'b0;
      bank_we[bank]   = 1'b0;
      bank_addr[bank] = '0;
      if (write_valid && (write_word[0] == 1'(bank))) begin
        bank_en[bank]   = 1'b1;
        bank_we[bank]   = 1'b1;
        bank_addr[bank] = write_word[BEAT_W-1:1];
      end
      if (read_now && (read_column[0] == 1'(bank))) begin
        bank_en[bank]   = 1'b1;
        bank_addr[bank] = read_column[BEAT_W-1:1];
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    usk_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(write_data),
        .rdata(bank_rdata[bank])
    );
  end

  // Write-back one cycle after the step that took the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      read_valid  <= 1'b0;
    end else begin
      write_valid <= step && taking && past_head;
      read_valid  <= read_now;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      write_word <= BEAT_W'(column);
      write_data <= word_new;
    end
    if (read_now) read_bank <= read_column[0];
  end

  // ===========================================================================
  // Read-ahead queue
  // ===========================================================================
  logic pop;
  logic push;
  logic fill_index;

  assign pop        = step && use_fetch;
  assign push       = read_valid;
  assign fill_index = 1'(fetch_count - 2'(pop));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_count <= '0;
    end else begin
      fetch_count <= fetch_count + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) fetch[0] <= fetch[1];
    if (push) fetch[fill_index] <= bank_rdata[read_bank];
  end

endmodule
