// =============================================================================
// usk_morph_tb.sv : unit testbench for the binary morphology
// =============================================================================

module usk_morph_tb;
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
  localparam int unsigned STAGES = 2;

  int unsigned frames = 400;
  int unsigned max_width = 40;
  bit          same_width = 1'b0;
  int unsigned errors;
  int unsigned checked           [STAGES];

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

  usk_beat_if bout (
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

  usk_morph dut (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (bin),
      .out  (bout),
      .slots(slots)
  );

  // ===========================================================================
  // Stream queues
  // ===========================================================================
  usk_beat_t   send_q       [          $];
  int unsigned idle_q       [          $];
  usk_beat_t   expect_q     [     STAGES] [          $];
  int unsigned rows_sent;
  int unsigned rows_out;
  int unsigned slot_last_row[      SLOTS];
  int unsigned gap_chance;
  int unsigned ready_chance;

  // ===========================================================================
  // Reference frame
  // ===========================================================================
  // Plane 0 is the input, plane k the output of stage k - 1
  bit          fg           [   STAGES+1] [FRAME_MAX_H] [GRID_W];
  bit          in_image     [FRAME_MAX_H] [     GRID_W];
  int          pix          [FRAME_MAX_H] [     GRID_W];

  function automatic bit tap(input int plane, input int y, input int x, input int width,
                             input int height);
    if (y < 0 || y >= height || x < 0 || x >= width) return 1'b0;
    return fg[plane][y][x] && in_image[y][x];
  endfunction

  function automatic bit morph(input int plane, input int y, input int x, input int width,
                               input int height, input usk_morph_cfg_t cfg);
    bit all_set;
    bit any_set;
    all_set = 1'b1;
    any_set = 1'b0;
    for (int dy = 0; dy < 3; dy++) begin
      for (int dx = 0; dx < 3; dx++) begin
        if (cfg.mask[3*dy+dx]) begin
          if (tap(plane, y + dy - 1, x + dx - 1, width, height)) any_set = 1'b1;
          else all_set = 1'b0;
        end
      end
    end
    case (cfg.mode)
      MORPH_ERODE:  return all_set;
      MORPH_DILATE: return any_set;
      default:      return tap(plane, y, x, width, height);
    endcase
  endfunction

  function automatic usk_morph_cfg_t random_cfg();
    usk_morph_cfg_t cfg;
    case ($urandom_range(
        3
    ))
      0:       cfg.mode = MORPH_PASS;
      1:       cfg.mode = MORPH_ERODE;
      default: cfg.mode = MORPH_DILATE;
    endcase
    case ($urandom_range(
        3
    ))
      0:       cfg.mask = 9'h1ff;
      1:       cfg.mask = 9'h0ba;
      default: cfg.mask = 9'($urandom_range(511));
    endcase
    return cfg;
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

  // Rows that the stages still hold at the end are not expected
  task automatic push_flush_row(input int unsigned expect_stages);
    int unsigned beats;
    beats = (newest_width + LANES - 1) / LANES;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      send_q.push_back(flush_beat(beat, beats));
      idle_q.push_back(($urandom_range(99) < gap_chance) ? $urandom_range(3, 1) : 0);
      for (int unsigned stage = 0; stage < expect_stages; stage++) begin
        expect_q[stage].push_back(flush_beat(beat, beats));
      end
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
    int unsigned density;
    int          cut;
    usk_ctx_t    ctx;

    // A slot is rewritten only once its last row has left the unit
    slot = index % SLOTS;
    while (rows_out <= slot_last_row[slot] && slot_last_row[slot] != '1) @(posedge clk);

    width                 = (index == 0 || same_width) ? max_width : $urandom_range(max_width, 1);
    height                = $urandom_range(FRAME_MAX_H, 1);
    beats                 = (width + LANES - 1) / LANES;
    density               = $urandom_range(100);
    cut                   = ($urandom_range(9) == 0) ? int'($urandom_range(beats - 1)) : -1;

    ctx                   = '0;
    ctx.width             = DIM_W'(width);
    ctx.height            = HEIGHT_W'(height);
    ctx.morph[0]          = random_cfg();
    ctx.morph[1]          = random_cfg();
    slot_table[slot].busy = 1'b1;
    slot_table[slot].ctx  = ctx;

    // Foreground and gray, with junk past the width and in padded beats
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(beats * LANES); x++) begin
        fg[0][y][x]    = ($urandom_range(99) < density);
        pix[y][x]      = $urandom_range(4095);
        in_image[y][x] = (x < int'(width));
        if (cut >= 0 && y == int'(height) - 1 && x >= cut * int'(LANES)) in_image[y][x] = 1'b0;
      end
    end

    // Reference stages
    for (int stage = 0; stage < int'(STAGES); stage++) begin
      for (int y = 0; y < int'(height); y++) begin
        for (int x = 0; x < int'(beats * LANES); x++) begin
          fg[stage+1][y][x] = in_image[y][x] &&
              morph(stage, y, x, int'(width), int'(height), ctx.morph[stage]);
        end
      end
    end

    // Rows and their expected outputs
    for (int y = 0; y < int'(height); y++) begin
      for (int unsigned beat = 0; beat < beats; beat++) begin
        usk_beat_t   value;
        usk_beat_t   expected;
        int unsigned idle;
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
          value.gray[lane]     = PIX_W'(pix[y][x]);
          value.fg[lane]       = fg[0][y][x];
        end
        for (int stage = 0; stage < int'(STAGES); stage++) begin
          expected = value;
          for (int lane = 0; lane < LANES; lane++) begin
            expected.fg[lane] = fg[stage+1][y][int'(beat*LANES)+lane];
          end
          expect_q[stage].push_back(expected);
        end
        idle = ($urandom_range(99) < gap_chance) ? $urandom_range(3, 1) : 0;
        // The ingress may leave a gap before a narrower frame, or not
        if (y == 0 && beat == 0 && beats < last_beats && ($urandom_range(1) == 1)) begin
          idle += last_beats - beats;
        end
        send_q.push_back(value);
        idle_q.push_back(idle);
      end
      slot_last_row[slot] = rows_sent;
      rows_sent++;
      last_beats = beats;
    end
    // Frame boundaries met inside the stages
    if (after_frame && width < newest_width) narrower++;
    if (after_frame && width > newest_width) wider++;
    if (after_frame && ctx.morph != newest_ctx.morph) switches++;
    after_frame  = 1'b1;
    next_row     = height;
    newest_width = width;
    newest_slot  = SLOT_W'(slot);
    newest_ctx   = ctx;

    repeat (($urandom_range(2) == 0) ? $urandom_range(FLUSH_ROWS) : 0) push_flush_row(STAGES);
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
    bout.ready <= ($urandom_range(99) < ready_chance);
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  task automatic compare(input int unsigned stage, input usk_beat_t actual);
    usk_beat_t expected;
    if (expect_q[stage].size() == 0) begin
      $error("stage %0d: beat with nothing expected, row %0d beat %0d", stage, actual.row,
             actual.beat);
      errors++;
      return;
    end
    expected = expect_q[stage].pop_front();
    checked[stage]++;
    if (actual !== expected) begin
      errors++;
      if (errors < 20) begin
        $error("stage %0d: mismatch row %0d beat %0d slot %0d", stage, expected.row, expected.beat,
               expected.slot);
        $display("  got  %h fg %b", actual, actual.fg);
        $display("  want %h fg %b", expected, expected.fg);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && dut.link[0].valid && dut.link[0].ready) compare(0, dut.link[0].data);
    if (rst_n && bout.valid && bout.ready) begin
      compare(1, bout.data);
      if (bout.data.last_beat) rows_out++;
    end
  end

  int unsigned quiet;
  int unsigned input_stalls;

  always @(posedge clk) begin
    if (rst_n && bin.valid && !bin.ready) input_stalls <= input_stalls + 1;
  end

  always @(posedge clk) begin
    if (!rst_n || (bout.valid && bout.ready) || expect_q[STAGES-1].size() == 0) quiet <= 0;
    else quiet <= quiet + 1;
    if (quiet == WATCHDOG) begin
      $display("FAIL usk_morph_tb: no output for %0d cycles, %0d beats pending", WATCHDOG,
               expect_q[STAGES-1].size());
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
    for (int stage = 0; stage < int'(STAGES); stage++) expect_q[stage].delete();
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
    checked      = '{default: 0};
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

    // Push the last rows out; each stage keeps one row inside
    push_flush_row(2);
    push_flush_row(1);
    push_flush_row(0);

    for (int stage = 0; stage < int'(STAGES); stage++) begin
      while (expect_q[stage].size() != 0) @(posedge clk);
    end
    repeat (50) @(posedge clk);

    $display("input stall cycles: %0d over %0d rows sent", input_stalls, rows_sent);
    $display(
        "frame boundaries: %0d narrower, %0d wider, %0d with new morphology settings; %0d resets",
        narrower, wider, switches, resets);
    if (frames >= 100 && (narrower == 0 || wider == 0 || switches == 0 || resets == 0)) begin
      $error("frame boundary cases not reached");
      errors++;
    end
    if (errors == 0 && checked[0] > 0 && checked[1] > 0) begin
      $display("PASS usk_morph_tb: %0d and %0d beats checked after stages 0 and 1, %0d rows",
               checked[0], checked[1], rows_out);
    end else begin
      $display("FAIL usk_morph_tb: %0d errors", errors);
      $fatal(1, "failed");
    end
    $finish;
  end

  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on BLKSEQ

endmodule
