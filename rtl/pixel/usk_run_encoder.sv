// =============================================================================
// usk_run_encoder.sv : foreground beats to runs, pieces and tallies
// =============================================================================

module usk_run_encoder
  import usk_pkg::*;
  import usk_run_enc_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          usk_beat_if.dst in,
          usk_run_if.src  out
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // Every accepted beat holds a credit until its transfer leaves the output
  // queue or it turns out to send none. Eight beats are in flight at full
  // rate, so sixteen credits keep the input at one beat per clock.
  localparam int unsigned CREDITS = 16;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);

  // ===========================================================================
  // Input and credits
  // ===========================================================================
  logic                alive;
  logic                accept;
  logic [CREDIT_W-1:0] credits_used;
  logic                returned_drop;
  logic                returned_pop;
  logic [   LANES-1:0] fg_in;

  assign in.ready     = alive && (credits_used < CREDIT_W'(CREDITS));
  assign accept       = in.valid && in.ready;
  assign fg_in        = in.data.fg & in.data.in_frame & {LANES{!in.data.flush}};
  assign returned_pop = out.valid && out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive        <= 1'b0;
      credits_used <= '0;
    end else begin
      alive <= 1'b1;
      credits_used <= credits_used + CREDIT_W'(accept) - CREDIT_W'(returned_drop)
                    - CREDIT_W'(returned_pop);
    end
  end

  // ===========================================================================
  // Previous row
  // ===========================================================================
  // The line is kept as words of sixteen beats, written once the current row
  // has filled a word, so one register-file macro holds it without a write
  // mask. A word is read at its first beat, before this row rewrites it.
  // Narrow builds use words of half a line, so the address and the slot
  // index both keep at least one bit.
  localparam int unsigned FULL_WORD_BEATS = 16;
  localparam int unsigned WORD_BEATS = (LINE_BEATS >= 2 * FULL_WORD_BEATS) ? FULL_WORD_BEATS
                                                                           : LINE_BEATS / 2;
  localparam int unsigned SLOT_BITS = $clog2(WORD_BEATS);
  localparam int unsigned LINE_W = WORD_BEATS * LANES;
  localparam int unsigned LINE_WORDS = LINE_BEATS / WORD_BEATS;
  localparam int unsigned WORD_W = BEAT_W - SLOT_BITS;

  logic [SLOT_BITS-1:0] in_slot;
  logic [   WORD_W-1:0] in_word;
  logic [   LINE_W-1:0] gather;
  logic [   LINE_W-1:0] gather_next;
  logic                 line_re;
  logic                 line_we;
  logic [   LINE_W-1:0] line_rdata;

  assign in_slot = in.data.beat[SLOT_BITS-1:0];
  assign in_word = in.data.beat[BEAT_W-1:SLOT_BITS];
  assign line_re = accept && (in_slot == '0);
  assign line_we = accept && (in_slot == '1 || in.data.last_beat);

  always_comb begin
    gather_next                       = gather;
    gather_next[in_slot*LANES+:LANES] = fg_in;
  end

  always_ff @(posedge clk) begin
    if (accept) gather <= gather_next;
  end

  usk_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(LINE_WORDS)
  ) u_line (
      .clk  (clk),
      .re   (line_re),
      .raddr(in_word),
      .rdata(line_rdata),
      .we   (line_we),
      .waddr(in_word),
      .wdata(gather_next)
  );

  // Later beats of a word take their bits from the copy of the read word
  logic              line_fresh;
  logic [LINE_W-1:0] line_held;
  logic [LINE_W-1:0] line_word;

  always_ff @(posedge clk) begin
    if (!rst_n) line_fresh <= 1'b0;
    else line_fresh <= line_re;
  end

  always_ff @(posedge clk) begin
    if (line_fresh) line_held <= line_rdata;
  end

  assign line_word = line_fresh ? line_rdata : line_held;

  // ===========================================================================
  // Arrival stage
  // ===========================================================================
  logic                  arrive_valid;
  usk_beat_t             arrive_beat;
  logic      [LANES-1:0] arrive_cur;
  logic      [LANES-1:0] arrive_upper;
  logic      [LANES-1:0] upper_raw;
  logic                  above_last;
  logic                  linked;

  always_ff @(posedge clk) begin
    if (!rst_n) arrive_valid <= 1'b0;
    else arrive_valid <= accept;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      arrive_beat <= in.data;
      arrive_cur  <= fg_in;
    end
  end

  // The row after a frame's last row sees background above, because the
  // last row already counted the windows below it.
  always_ff @(posedge clk) begin
    if (!rst_n) above_last <= 1'b1;
    else if (arrive_valid && arrive_beat.last_beat) above_last <= arrive_beat.last_row;
  end

  // The stored row is already masked to its own width. Padded beats of a
  // truncated frame have in_frame clear, yet the windows below the row above
  // them still count, so the upper bits are not masked again here.
  assign upper_raw    = line_word[arrive_beat.beat[SLOT_BITS-1:0]*LANES+:LANES];
  assign linked       = !arrive_beat.first_row && !above_last;
  assign arrive_upper = upper_raw & {LANES{linked}};

  // ===========================================================================
  // Hold stage
  // ===========================================================================
  // A beat waits here for the next beat of its row, whose lane 0 tells
  // whether a run or upper run ending at lane 3 goes on.
  logic                  hold_valid;
  // The classified bits travel in hold_cur, so fg and trunc go unread
  // verilator lint_off UNUSEDSIGNAL
  usk_beat_t             hold_beat;
  // verilator lint_on UNUSEDSIGNAL
  logic      [LANES-1:0] hold_cur;
  logic      [LANES-1:0] hold_upper;
  logic                  release_hold;

  assign release_hold = hold_valid && (hold_beat.last_beat || arrive_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) hold_valid <= 1'b0;
    else if (arrive_valid) hold_valid <= 1'b1;
    else if (release_hold) hold_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (arrive_valid) begin
      hold_beat  <= arrive_beat;
      hold_cur   <= arrive_cur;
      hold_upper <= arrive_upper;
    end
  end

  // ===========================================================================
  // Window stage
  // ===========================================================================
  logic                      win_valid;
  usk_beat_pos_t             win_pos;
  usk_pix4_t                 win_gray;
  logic          [LANES-1:0] win_cur;
  logic          [LANES-1:0] win_upper;
  logic                      win_cur_prev;
  logic                      win_cur_next;
  logic                      win_upper_prev;
  logic                      win_upper_next;
  logic                      lane3_cur;
  logic                      lane3_upper;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_valid   <= 1'b0;
      lane3_cur   <= 1'b0;
      lane3_upper <= 1'b0;
    end else begin
      win_valid <= release_hold;
      if (release_hold) begin
        lane3_cur   <= hold_cur[LANES-1];
        lane3_upper <= hold_upper[LANES-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_hold) begin
      win_pos.beat       <= hold_beat.beat;
      win_pos.row        <= hold_beat.row;
      win_pos.slot       <= hold_beat.slot;
      win_pos.first_beat <= hold_beat.first_beat;
      win_pos.last_beat  <= hold_beat.last_beat;
      win_pos.first_row  <= hold_beat.first_row;
      win_pos.last_row   <= hold_beat.last_row;
      win_pos.flush      <= hold_beat.flush;
      win_gray           <= hold_beat.gray;
      win_cur            <= hold_cur;
      win_upper          <= hold_upper;
      win_cur_prev       <= !hold_beat.first_beat && lane3_cur;
      win_upper_prev     <= !hold_beat.first_beat && lane3_upper;
      win_cur_next       <= !hold_beat.last_beat && arrive_cur[0];
      win_upper_next     <= !hold_beat.last_beat && arrive_upper[0];
    end
  end

  usk_beat_code_t win_code;

  usk_run_window u_window (
      .cur       (win_cur),
      .cur_prev  (win_cur_prev),
      .cur_next  (win_cur_next),
      .upper     (win_upper),
      .upper_prev(win_upper_prev),
      .upper_next(win_upper_next),
      .row_start (win_pos.first_beat),
      .bottom    (win_pos.last_row),
      .code      (win_code)
  );

  // ===========================================================================
  // Segment features
  // ===========================================================================
  logic                      feat_valid;
  usk_beat_pos_t             feat_pos;
  usk_beat_code_t            feat_code;
  usk_seg_feat_t  [SEGS-1:0] feat_seg;

  usk_run_feature u_feature (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (win_valid),
      .in_pos   (win_pos),
      .in_gray  (win_gray),
      .in_code  (win_code),
      .out_valid(feat_valid),
      .out_pos  (feat_pos),
      .out_code (feat_code),
      .out_feat (feat_seg)
  );

  // ===========================================================================
  // Accumulation
  // ===========================================================================
  logic         xfer_valid;
  usk_runbeat_t xfer_data;

  usk_run_accum u_accum (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (feat_valid),
      .in_pos    (feat_pos),
      .in_code   (feat_code),
      .in_feat   (feat_seg),
      .in_dropped(returned_drop),
      .out_valid (xfer_valid),
      .out_data  (xfer_data)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================
  localparam int unsigned QUEUE_COUNT_W = $clog2(CREDITS + 1);

  // Read only by the bound checker, since the credits already bound the queue
  // verilator lint_off UNUSEDSIGNAL
  logic                     xfer_ready;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  // A transfer holds its beat's credit until it leaves, so the queue has room
  // for every push without the pop of the same cycle. It is credited to keep
  // out.ready, a port with half the period, off the write enables.
  usk_fifo #(
      .WIDTH   ($bits(usk_runbeat_t)),
      .DEPTH   (CREDITS),
      .CREDITED(1'b1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (xfer_valid),
      .in_ready (xfer_ready),
      .in_data  (xfer_data),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (out.data),
      .count    (queue_count)
  );

endmodule
