// =============================================================================
// usk_classifier_tb.sv : unit testbench for the classifier
// =============================================================================

module usk_classifier_tb;
  import usk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int unsigned WATCHDOG = 500000;
  localparam int unsigned CSR_WATCHDOG = 1000;
  // PREADY follows the ack by a cycle, so the 16-cycle bound of a LUT_DATA
  // write leaves 14 cycles from the request to the ack.
  localparam int unsigned LUT_WRITE_LIMIT = 14;
  localparam int unsigned HOLD_CYCLES = 400;
  localparam int unsigned LUT_SIZE = 4096;
  localparam int unsigned WIDTH = 64;
  localparam int unsigned ROWS = 16;
  localparam int unsigned PHASES = 24;

  // ===========================================================================
  // Clock, reset and unit under test
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  usk_gray_if gin (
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
  usk_csr_if csr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_classifier dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .in     (gin),
      .out    (bout),
      .slots  (slots),
      .lut_csr(csr)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================
  bit       lut[    2] [LUT_SIZE];
  usk_ctx_t ctx[SLOTS];

  function automatic int source(input usk_gray_beat_t b, input int sel, input int lane);
    if (sel >= 1 && sel <= 4) return int'(b.derived[sel-1][lane]);
    return int'(b.base.gray[lane]);
  endfunction

  function automatic logic [LANES-1:0] classify(input usk_gray_beat_t b);
    logic     [LANES-1:0] fg;
    usk_ctx_t             c;
    c = ctx[b.base.slot];
    for (int lane = 0; lane < LANES; lane++) begin
      int level, index, x, y;
      bit thr, table_bit, decision, keep;
      level = source(b, int'(c.thr_src), lane);
      thr   = level >= int'(c.thr_lo) && level <= int'(c.thr_hi);
      if (c.lut_pair)
        index = (source(
            b, int'(c.lut_src_a), lane
        ) / 64) * 64 + source(
            b, int'(c.lut_src_b), lane
        ) / 64;
      else index = source(b, int'(c.lut_src_a), lane);
      table_bit = lut[c.lut_page][index];
      case (int'(c.combine))
        1:       decision = table_bit;
        2:       decision = thr & table_bit;
        3:       decision = thr | table_bit;
        4:       decision = thr ^ table_bit;
        default: decision = thr;
      endcase
      decision ^= c.invert;
      x    = int'(b.base.beat) * LANES + lane;
      y    = int'(b.base.row);
      keep = (c.roi_enable == '0);
      for (int r = 0; r < ROIS; r++)
      if (c.roi_enable[r] && x >= int'(c.roi[r].x0) && x <= int'(c.roi[r].x1)
            && y >= int'(c.roi[r].y0) && y <= int'(c.roi[r].y1))
        keep = 1'b1;
      fg[lane] = decision && keep && b.base.in_frame[lane] && !b.base.flush;
    end
    return fg;
  endfunction

  function automatic usk_ctx_t random_ctx(input bit page);
    usk_ctx_t c;
    int lo, hi;
    c            = '0;
    c.width      = DIM_W'(WIDTH);
    c.height     = HEIGHT_W'(ROWS);
    c.thr_src    = usk_src_e'($urandom_range(7));
    lo           = $urandom_range(4095);
    hi           = $urandom_range(4095);
    c.thr_lo     = PIX_W'(lo < hi ? lo : hi);
    c.thr_hi     = PIX_W'(lo < hi ? hi : lo);
    c.lut_pair   = $urandom_range(1);
    c.lut_src_a  = usk_src_e'($urandom_range(7));
    c.lut_src_b  = usk_src_e'($urandom_range(7));
    c.lut_page   = page;
    c.combine    = usk_comb_e'($urandom_range(7));
    c.invert     = $urandom_range(1);
    c.roi_enable = $urandom_range(1) ? ROIS'($urandom()) : '0;
    for (int r = 0; r < ROIS; r++) begin
      int x0, x1, y0, y1;
      x0          = $urandom_range(WIDTH - 1);
      x1          = $urandom_range(WIDTH - 1);
      y0          = $urandom_range(ROWS - 1);
      y1          = $urandom_range(ROWS - 1);
      c.roi[r].x0 = COL_W'(x0);
      c.roi[r].x1 = COL_W'(x1);
      c.roi[r].y0 = ROW_W'(y0);
      c.roi[r].y1 = ROW_W'(y1);
    end
    return c;
  endfunction

  // ===========================================================================
  // Register host
  // ===========================================================================
  int errors;
  int csr_wait;

  task automatic fail(input string message);
    $display("FAIL %0t %s", $time, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  task automatic csr_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited;
    @(negedge clk);
    csr.req   = 1'b1;
    csr.write = write;
    csr.addr  = addr;
    csr.wdata = wdata;
    waited    = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > CSR_WATCHDOG) begin
        $display("FAIL %0t register access at %h not acknowledged in %0d cycles", $time, addr,
                 CSR_WATCHDOG);
        $fatal(1, "register access hangs");
      end
    end while (!csr.ack);
    rdata    = csr.rdata;
    err      = csr.err;
    csr_wait = waited;
    @(posedge clk);
    #1;
    csr.req = 1'b0;
  endtask

  task automatic load_page(input bit page, input int first, input int count);
    logic [31:0] rdata;
    bit          err;
    csr_access(1'b1, REG_LUT_ADDR, 32'(page * LUT_SIZE + first), rdata, err);
    for (int i = 0; i < count; i++) begin
      bit value;
      value              = $urandom_range(1);
      lut[page][first+i] = value;
      csr_access(1'b1, REG_LUT_DATA, 32'(value), rdata, err);
      if (err) fail("LUT data write answered with an error");
      if (csr_wait > LUT_WRITE_LIMIT)
        fail($sformatf("LUT data write acknowledged after %0d cycles", csr_wait));
    end
    csr_access(1'b0, REG_LUT_ADDR, 0, rdata, err);
    if (rdata != 32'((page * LUT_SIZE + first + count) % (2 * LUT_SIZE)))
      fail($sformatf("LUT address reads %0h after the writes", rdata));
  endtask

  // ===========================================================================
  // Pixel stream
  // ===========================================================================
  usk_gray_beat_t             beats      [$];
  logic           [LANES-1:0] expect_fg  [$];
  usk_beat_t                  expect_beat[$];
  int                         gap_pct;
  int                         stall_pct;
  longint                     checked;
  longint                     foreground;

  // Position fields of beat b on row y
  function automatic usk_gray_beat_t frame_beat(input int slot, input int y, input int b);
    usk_gray_beat_t beat;
    beat                 = '0;
    beat.base.beat       = BEAT_W'(b);
    beat.base.row        = ROW_W'(y);
    beat.base.slot       = SLOT_W'(slot);
    beat.base.first_beat = (b == 0);
    beat.base.last_beat  = (b == WIDTH / LANES - 1);
    beat.base.first_row  = (y == 0);
    beat.base.last_row   = (y == ROWS - 1);
    return beat;
  endfunction

  task automatic add_frame(input int slot, input bit raw_only);
    for (int y = 0; y < ROWS + 1; y++) begin
      for (int b = 0; b < WIDTH / LANES; b++) begin
        usk_gray_beat_t beat;
        beat                 = frame_beat(slot, y, b);
        beat.base.flush      = (y == ROWS);
        beat.base.in_frame   = LANES'($urandom_range(15)) | 4'b0001;
        for (int lane = 0; lane < LANES; lane++) begin
          beat.base.gray[lane] = PIX_W'($urandom());
          for (int s = 0; s < SOURCES - 1; s++)
          beat.derived[s][lane] = raw_only ? beat.base.gray[lane] : PIX_W'($urandom());
        end
        beats.push_back(beat);
      end
    end
  endtask

  initial begin
    gin.valid = 1'b0;
    gin.data  = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) gin.valid = 1'b0;
      if (!gin.valid && beats.size() > 0 && rst_n && $urandom_range(99) >= gap_pct) begin
        gin.valid = 1'b1;
        gin.data  = beats[0];
      end
      #1;
      if (gin.valid && gin.ready) begin
        expect_fg.push_back(classify(beats[0]));
        expect_beat.push_back(beats[0].base);
        void'(beats.pop_front());
        @(posedge clk);
        #1;
        gin.valid = 1'b0;
      end
    end
  end

  initial begin
    bout.ready = 1'b0;
    forever begin
      @(negedge clk);
      bout.ready = ($urandom_range(99) >= stall_pct);
      #1;
      if (rst_n && bout.valid && bout.ready) begin
        usk_beat_t want;
        if (expect_fg.size() == 0) fail("beat with none expected");
        else begin
          want    = expect_beat.pop_front();
          want.fg = expect_fg.pop_front();
          if (bout.data != want)
            fail($sformatf(
                 "row %0d beat %0d: fg %b want %b", want.row, want.beat, bout.data.fg, want.fg));
          checked++;
          foreground += $countones(want.fg);
        end
      end
    end
  end

  // Raw gray values that look up the given LUT entries in turn
  task automatic add_index_frame(input int slot, input int indices[$]);
    int next;
    next = 0;
    for (int y = 0; y < ROWS; y++) begin
      for (int b = 0; b < WIDTH / LANES; b++) begin
        usk_gray_beat_t beat;
        beat                 = frame_beat(slot, y, b);
        beat.base.in_frame   = '1;
        for (int lane = 0; lane < LANES; lane++) begin
          beat.base.gray[lane] = PIX_W'(indices[next]);
          for (int s = 0; s < SOURCES - 1; s++) beat.derived[s][lane] = beat.base.gray[lane];
          next = (next + 1) % indices.size();
        end
        beats.push_back(beat);
      end
    end
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((beats.size() > 0 || expect_fg.size() > 0) && guard < WATCHDOG) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= WATCHDOG) fail("watchdog");
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    logic [31:0] rdata;
    bit          err;
    errors     = 0;
    gap_pct    = 0;
    stall_pct  = 0;
    csr.req    = 1'b0;
    csr.write  = 1'b0;
    csr.addr   = '0;
    csr.wdata  = '0;
    slots.info = '0;
    rst_n      = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Unknown addresses answer with an error
    csr_access(1'b1, 16'h0048, 0, rdata, err);
    if (!err) fail("unknown address accepted");

    load_page(1'b0, 0, LUT_SIZE);
    load_page(1'b1, 0, LUT_SIZE);

    for (int phase = 0; phase < PHASES; phase++) begin
      bit page;
      page = phase[0];
      for (int s = 0; s < SLOTS; s++) begin
        ctx[s]             = random_ctx(page);
        slots.info[s].busy = 1'b1;
        slots.info[s].ctx  = ctx[s];
      end
      gap_pct   = (phase % 3) * 30;
      stall_pct = (phase % 4) * 25;
      for (int f = 0; f < 4; f++) add_frame($urandom_range(SLOTS - 1), phase >= PHASES / 2);

      // Rewrite part of the page not in use while pixels stream
      fork
        load_page(!page, $urandom_range(LUT_SIZE - 300), 256);
      join_none
      drain();
      wait fork;
    end

    // LUT writes while the output is held
    begin
      bit page;
      bit held;
      int indices[$];
      page = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        ctx[s]            = random_ctx(page);
        slots.info[s].ctx = ctx[s];
      end
      gap_pct   = 0;
      stall_pct = 100;
      add_frame(0, 1'b0);
      repeat (50) @(posedge clk);
      if (!bout.valid || gin.ready) fail("pipeline not full before the held writes");

      held = 1'b1;
      fork
        begin
          repeat (HOLD_CYCLES) @(posedge clk);
          held      = 1'b0;
          stall_pct = 0;
        end
        begin
          for (int run = 0; run < 4; run++) begin
            int first;
            first = 64 * $urandom_range(60) + 58 + run;
            load_page(!page, first, 12);
            for (int i = 0; i < 12; i++) indices.push_back(first + i);
          end
          if (!held) fail("output released before the LUT writes completed");
        end
      join
      drain();

      // Look up every written entry from the LUT alone
      for (int s = 0; s < SLOTS; s++) begin
        ctx[s]            = '0;
        ctx[s].width      = DIM_W'(WIDTH);
        ctx[s].height     = HEIGHT_W'(ROWS);
        ctx[s].lut_src_a  = SRC_RAW;
        ctx[s].lut_page   = !page;
        ctx[s].combine    = COMB_LUT;
        slots.info[s].ctx = ctx[s];
      end
      add_index_frame(1, indices);
      drain();
    end

    // Reads of the data register return zero
    csr_access(1'b0, REG_LUT_DATA, 0, rdata, err);
    if (rdata != 0 || err) fail("LUT data read");

    // Resets in mid-traffic, with beats offered in the first cycle after
    for (int i = 0; i < 3; i++) begin
      stall_pct = 30 * i;
      for (int f = 0; f < 3; f++) add_frame($urandom_range(SLOTS - 1), 1'b0);
      repeat ($urandom_range(20, 400)) @(posedge clk);
      #2;
      rst_n = 1'b0;
      beats.delete();
      expect_fg.delete();
      expect_beat.delete();
      repeat ($urandom_range(1, 3)) @(posedge clk);
      #2;
      rst_n = 1'b1;
      for (int f = 0; f < 2; f++) add_frame($urandom_range(SLOTS - 1), 1'b0);
      drain();
    end

    $display("%0d beats checked, %0d foreground pixels", checked, foreground);
    if (errors == 0 && checked > 0) $display("PASS usk_classifier_tb");
    else $error("FAIL usk_classifier_tb: %0d errors", errors);
    $finish;
  end

endmodule
