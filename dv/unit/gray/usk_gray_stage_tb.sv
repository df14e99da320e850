// =============================================================================
// usk_gray_stage_tb.sv : unit testbench for the gray neighborhood stage
// =============================================================================

module usk_gray_stage_tb;
  import usk_pkg::*;

  // Monitors keep scratch values in blocking variables, and integer indices
  // are wider than the arrays they address.
  // verilator lint_off BLKSEQ
  // verilator lint_off UNUSEDSIGNAL

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned FRAME_MAX_H = 12;
  localparam int unsigned GRID_W = MAX_WIDTH;
  localparam int unsigned DELAY_ROWS = 1;
  localparam int unsigned SOBEL_MAX = 4095;

  int unsigned frames = 400;
  int unsigned max_width = 40;
  bit          same_width = 1'b0;
  int unsigned errors;
  int unsigned checked;

  // ===========================================================================
  // Clock, reset and unit under test
  // ===========================================================================
  logic        clk;
  logic        rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  usk_beat_if bin (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_gray_if gout (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_slot_t [SLOTS-1:0] slot_table;

  assign slots.info          = slot_table;
  assign slots.release_valid = 1'b0;
  assign slots.release_slot  = '0;

  usk_gray_stage dut (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (bin),
      .out  (gout),
      .slots(slots)
  );

  // ===========================================================================
  // Stream queues
  // ===========================================================================
  usk_beat_t      send_q       [          $];
  int unsigned    idle_q       [          $];
  usk_gray_beat_t expect_q     [          $];
  int unsigned    rows_sent;
  int unsigned    rows_out;
  int unsigned    slot_last_row[      SLOTS];
  int unsigned    gap_chance;
  int unsigned    ready_chance;

  // ===========================================================================
  // Reference frame
  // ===========================================================================
  int             pix          [FRAME_MAX_H] [GRID_W];
  bit             in_image     [FRAME_MAX_H] [GRID_W];

  function automatic int clamp(input int value, input int low, input int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int at(input int y, input int x, input int width, input int height);
    return pix[clamp(y, 0, height-1)][clamp(x, 0, width-1)];
  endfunction

  // Derived sources of one pixel: smooth, Sobel, maximum, minimum
  function automatic void reference(input int y, input int x, input int width, input int height,
                                    input int shift, output int result[4]);
    int smooth;
    int gx;
    int gy;
    int high;
    int low;
    int weight [3] = '{1, 2, 1};
    smooth = 0;
    high   = 0;
    low    = 4095;
    for (int dy = -1; dy <= 1; dy++) begin
      for (int dx = -1; dx <= 1; dx++) begin
        int value;
        value = at(y + dy, x + dx, width, height);
        smooth += weight[dy+1] * weight[dx+1] * value;
        if (value > high) high = value;
        if (value < low) low = value;
      end
    end
    gx = 0;
    gy = 0;
    for (int k = -1; k <= 1; k++) begin
      gx += weight[k+1] * (at(y + k, x + 1, width, height) - at(y + k, x - 1, width, height));
      gy += weight[k+1] * (at(y + 1, x + k, width, height) - at(y - 1, x + k, width, height));
    end
    if (gx < 0) gx = -gx;
    if (gy < 0) gy = -gy;
    result[0] = smooth >> 4;
    result[1] = ((gx + gy) >> shift) > SOBEL_MAX ? SOBEL_MAX : ((gx + gy) >> shift);
    result[2] = high;
    result[3] = low;
  endfunction

  // ===========================================================================
  // Frame generator
  // ===========================================================================
  int unsigned              next_row;
  int unsigned              narrower;
  int unsigned              wider;
  int unsigned              switches;
  int unsigned              resets;
  bit                       after_frame;
  usk_ctx_t                 newest_ctx;
  int unsigned              last_beats;
  int unsigned              newest_width;
  logic        [SLOT_W-1:0] newest_slot;

  function automatic usk_beat_t flush_beat(input int unsigned beat, input int unsigned beats);
    usk_beat_t value;
    value            = '0;
    value.beat       = BEAT_W'(beat);
    value.first_beat = (beat == 0);
    value.last_beat  = (beat == beats - 1);
    value.row        = ROW_W'(next_row);
    value.slot       = newest_slot;
    value.flush      = 1'b1;
    return value;
  endfunction

  task automatic push_flush_row(input bit expect_it);
    int unsigned beats;
    beats = (newest_width + LANES - 1) / LANES;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      usk_gray_beat_t expected;
      send_q.push_back(flush_beat(beat, beats));
      idle_q.push_back(($urandom_range(99) < gap_chance) ? $urandom_range(3, 1) : 0);
      expected      = '0;
      expected.base = flush_beat(beat, beats);
      if (expect_it) expect_q.push_back(expected);
    end
    slot_last_row[newest_slot] = rows_sent;
    rows_sent++;
    next_row++;
    after_frame = 1'b0;
    last_beats  = beats;
  endtask

  task automatic push_frame(input int unsigned index);
    int unsigned width;
    int unsigned height;
    int unsigned beats;
    int unsigned slot;
    int unsigned shift;
    int unsigned style;
    int          cut;
    usk_ctx_t    ctx;

    // A slot is rewritten only once its last row has left the stage
    slot = index % SLOTS;
    while (rows_out <= slot_last_row[slot] && slot_last_row[slot] != '1) @(posedge clk);

    width                 = (index == 0 || same_width) ? max_width : $urandom_range(max_width, 1);
    height                = $urandom_range(FRAME_MAX_H, 1);
    beats                 = (width + LANES - 1) / LANES;
    shift                 = $urandom_range(3);
    style                 = $urandom_range(3);
    cut                   = ($urandom_range(9) == 0) ? int'($urandom_range(beats - 1)) : -1;

    ctx                   = '0;
    ctx.width             = DIM_W'(width);
    ctx.height            = HEIGHT_W'(height);
    ctx.sobel_shift       = 2'(shift);
    slot_table[slot].busy = 1'b1;
    slot_table[slot].ctx  = ctx;

    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(beats * LANES); x++) begin
        case (style)
          0:       pix[y][x] = $urandom_range(4095);
          1:       pix[y][x] = ($urandom_range(1) == 1) ? 4095 : 0;
          2:       pix[y][x] = (x * 97 + y * 311) % 4096;
          default: pix[y][x] = $urandom_range(40) + 2000;
        endcase
        in_image[y][x] = (x < int'(width));
        // A truncated last row is padded with background from the cut on
        if (cut >= 0 && y == int'(height) - 1 && x >= cut * int'(LANES)) begin
          pix[y][x]      = 0;
          in_image[y][x] = 1'b0;
        end
      end
    end

    // Rows and their expected outputs
    for (int y = 0; y < int'(height); y++) begin
      for (int unsigned beat = 0; beat < beats; beat++) begin
        usk_beat_t      value;
        usk_gray_beat_t expected;
        int             result   [4];
        int unsigned    idle;
        value            = '0;
        value.beat       = BEAT_W'(beat);
        value.first_beat = (beat == 0);
        value.last_beat  = (beat == beats - 1);
        value.row        = ROW_W'(y);
        value.slot       = SLOT_W'(slot);
        value.first_row  = (y == 0);
        value.last_row   = (y == int'(height) - 1);
        value.trunc      = (cut >= 0 && y == int'(height) - 1 && int'(beat) >= cut);
        for (int lane = 0; lane < LANES; lane++) begin
          int x;
          x                    = int'(beat * LANES) + lane;
          value.in_frame[lane] = in_image[y][x];
          // Lanes past the width carry junk that the stage must ignore
          value.gray[lane]     = PIX_W'((x < int'(width)) ? pix[y][x] : $urandom_range(4095));
        end
        expected      = '0;
        expected.base = value;
        for (int lane = 0; lane < LANES; lane++) begin
          int x;
          x = int'(beat * LANES) + lane;
          if (value.in_frame[lane]) begin
            reference(y, x, int'(width), int'(height), int'(shift), result);
            for (int source = 0; source < 4; source++) begin
              expected.derived[source][lane] = PIX_W'(result[source]);
            end
          end
        end
        idle = ($urandom_range(99) < gap_chance) ? $urandom_range(3, 1) : 0;
        // The ingress may leave a gap before a narrower frame, or not
        if (y == 0 && beat == 0 && beats < last_beats && ($urandom_range(1) == 1)) begin
          idle += last_beats - beats;
        end
        send_q.push_back(value);
        idle_q.push_back(idle);
        expect_q.push_back(expected);
      end
      slot_last_row[slot] = rows_sent;
      rows_sent++;
      last_beats = beats;
    end
    // Frame boundaries met inside the stages
    if (after_frame && width < newest_width) narrower++;
    if (after_frame && width > newest_width) wider++;
    if (after_frame && ctx.sobel_shift != newest_ctx.sobel_shift) switches++;
    after_frame  = 1'b1;
    next_row     = height;
    newest_width = width;
    newest_slot  = SLOT_W'(slot);
    newest_ctx   = ctx;

    // Flush rows, as the ingress injects them when no frame waits
    repeat (($urandom_range(2) == 0) ? $urandom_range(FLUSH_ROWS) : 0) push_flush_row(1'b1);
  endtask

  // ===========================================================================
  // Driver
  // ===========================================================================
  // A beat taken from the queue before a reset is dropped, not sent after it
  int unsigned epoch;

  initial begin
    int unsigned idle;
    int unsigned taken_epoch;
    usk_beat_t   value;
    bin.valid = 1'b0;
    bin.data  = '0;
    forever begin
      if (!rst_n || send_q.size() == 0) begin
        bin.valid <= 1'b0;
        @(posedge clk);
      end else begin
        taken_epoch = epoch;
        idle        = idle_q.pop_front();
        value       = send_q.pop_front();
        if (idle != 0) begin
          bin.valid <= 1'b0;
          repeat (idle) @(posedge clk);
        end
        // VALID is not dropped after the handshake. The next pass drives it
        // once in the same time step, because two updates there may be
        // applied in either order.
        if (rst_n && taken_epoch == epoch) begin
          bin.valid <= 1'b1;
          bin.data  <= value;
          @(posedge clk iff (bin.ready || !rst_n));
        end
      end
    end
  end

  // ===========================================================================
  // Downstream ready
  // ===========================================================================
  always @(posedge clk) begin
    gout.ready <= ($urandom_range(99) < ready_chance);
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && gout.valid && gout.ready) begin
      usk_gray_beat_t expected;
      if (expect_q.size() == 0) begin
        $error("output beat with nothing expected: row %0d beat %0d", gout.data.base.row,
               gout.data.base.beat);
        errors++;
      end else begin
        expected = expect_q.pop_front();
        checked++;
        if (gout.data !== expected) begin
          errors++;
          if (errors < 20) begin
            $error("mismatch row %0d beat %0d slot %0d flush %0d", expected.base.row,
                   expected.base.beat, expected.base.slot, expected.base.flush);
            $display("  got  base %h derived %h", gout.data.base, gout.data.derived);
            $display("  want base %h derived %h", expected.base, expected.derived);
          end
        end
        if (gout.data.base.last_beat) rows_out++;
      end
    end
  end

  // ===========================================================================
  // Progress watchdog
  // ===========================================================================
  int unsigned quiet;
  int unsigned input_stalls;

  always @(posedge clk) begin
    if (rst_n && bin.valid && !bin.ready) input_stalls <= input_stalls + 1;
  end

  always @(posedge clk) begin
    if (!rst_n || (gout.valid && gout.ready) || expect_q.size() == 0) quiet <= 0;
    else quiet <= quiet + 1;
    if (quiet == WATCHDOG) begin
      $display("FAIL usk_gray_stage_tb: no output for %0d cycles, %0d beats pending", WATCHDOG,
               expect_q.size());
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  // The next frame is queued while reset is held, so its first beat is
  // offered in the first cycle after reset ends.
  task automatic reset_in_traffic(input int unsigned index);
    while (send_q.size() == 0) @(posedge clk);
    repeat ($urandom_range(5)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    epoch++;
    resets++;
    send_q.delete();
    idle_q.delete();
    expect_q.delete();
    for (int slot = 0; slot < SLOTS; slot++) slot_last_row[slot] = '1;
    last_beats  = 0;
    after_frame = 1'b0;
    rows_sent   = rows_out;
    repeat (2) @(posedge clk);
    push_frame(index);
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    rst_n        = 1'b0;
    errors       = 0;
    input_stalls = 0;
    checked      = 0;
    slot_table   = '0;
    rows_sent    = 0;
    rows_out     = 0;
    next_row     = 0;
    last_beats   = 0;
    newest_width = 4;
    newest_slot  = '0;
    newest_ctx   = '0;
    after_frame  = 1'b0;
    narrower     = 0;
    wider        = 0;
    switches     = 0;
    resets       = 0;
    epoch        = 0;
    gap_chance   = 0;
    ready_chance = 100;
    for (int slot = 0; slot < SLOTS; slot++) slot_last_row[slot] = '1;
    if ($value$plusargs("frames=%d", frames)) $display("frames %0d", frames);
    if ($value$plusargs("max_width=%d", max_width)) $display("widths up to %0d", max_width);
    same_width = $test$plusargs("same_width");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned index = 0; index < frames; index++) begin
      // Phases: full rate, upstream gaps, downstream stalls, both
      gap_chance   = ((index / 50) % 2 == 1) ? 30 : 0;
      ready_chance = ((index / 100) % 2 == 1) ? 60 : 100;
      if (index == frames / 2 && index > 0) reset_in_traffic(index);
      else push_frame(index);
    end

    // Push the last rows out; the final row stays in_image
    for (int unsigned row = 0; row < DELAY_ROWS; row++) push_flush_row(1'b1);
    push_flush_row(1'b0);

    while (expect_q.size() != 0) @(posedge clk);
    repeat (50) @(posedge clk);

    if (expect_q.size() != 0) begin
      $error("%0d beats never came out", expect_q.size());
      errors++;
    end
    $display("input stall cycles: %0d over %0d rows sent", input_stalls, rows_sent);
    $display("frame boundaries: %0d narrower, %0d wider, %0d with a new Sobel shift; %0d resets",
             narrower, wider, switches, resets);
    if (frames >= 100 && (narrower == 0 || wider == 0 || switches == 0 || resets == 0)) begin
      $error("frame boundary cases not reached");
      errors++;
    end
    if (errors == 0 && checked > 0) begin
      $display("PASS usk_gray_stage_tb: %0d beats in %0d rows checked", checked, rows_out);
    end else begin
      $display("FAIL usk_gray_stage_tb: %0d errors, %0d beats checked", errors, checked);
      $fatal(1, "failed");
    end
    $finish;
  end

  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on BLKSEQ

endmodule
