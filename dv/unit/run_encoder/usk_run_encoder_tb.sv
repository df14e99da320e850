// =============================================================================
// usk_run_encoder_tb.sv : unit testbench for the run encoder
// =============================================================================

module usk_run_encoder_tb;
  import usk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned SMALL_MAX = (MAX_WIDTH < 64) ? MAX_WIDTH : 64;
  localparam int unsigned NARROW = (MAX_WIDTH > 64) ? 64 : MAX_WIDTH / 4;
  localparam int SCAN_REACH = 4 * MARKER_BEATS + 4;

  typedef enum int {
    PAT_RANDOM,
    PAT_FULL,
    PAT_EMPTY,
    PAT_ALTERNATE,
    PAT_CHECKER,
    PAT_STRIPES,
    PAT_PAIRS,
    PAT_COMB,
    PAT_MIXED
  } pattern_e;

  // ===========================================================================
  // Expected stream
  // ===========================================================================
  typedef struct {
    int     x_start;
    int     x_end;
    longint sum_x;
    longint sum_x2;
    longint gray_sum;
    int     gray_min;
    int     gray_max;
    int     q1;
    int     q2;
    int     q3;
    int     qd;
  } exp_run_t;

  typedef struct {
    int q1;
    int q2;
  } exp_tally_t;

  class ExpRow;
    int         row;
    int         slot;
    bit         first_row;
    bit         last_row;
    bit         flush;
    int         width;
    exp_run_t   runs          [ $];
    exp_tally_t tallies       [ $];
    bit         fg            [];
    // Non-empty, non-full windows of the frame, set on its last row
    longint     frame_windows;
  endclass

  ExpRow     expected[$];
  usk_beat_t beats   [$];

  // ===========================================================================
  // Clock, reset and unit under test
  // ===========================================================================
  logic      clk;
  logic      rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  usk_beat_if bin (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_run_if rout (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_run_encoder dut (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (bin),
      .out  (rout)
  );

  // ===========================================================================
  // Reference run splitter
  // ===========================================================================
  // Pixel by pixel over one frame, independent of the beat structure
  function automatic bit pixel(ref bit image[][], input int y, input int x, input int width,
                               input int height);
    if (y < 0 || y >= height || x < 0 || x >= width) return 1'b0;
    return image[y][x];
  endfunction

  function automatic void run_ids(ref bit image[][], input int y, input int width, input int height,
                                  ref int ids[], ref exp_run_t runs[$], ref int gray[][]);
    int count;
    ids = new[width + 2];
    foreach (ids[i]) ids[i] = -1;
    count = 0;
    runs.delete();
    if (y < 0 || y >= height) return;
    for (int x = 0; x < width; x++) begin
      if (!image[y][x]) continue;
      if (x == 0 || !image[y][x-1]) begin
        exp_run_t run;
        run = '{x, x, 0, 0, 0, 4095, 0, 0, 0, 0, 0};
        runs.push_back(run);
        count++;
      end
      ids[x+1]            = count - 1;
      runs[count-1].x_end = x;
      runs[count-1].sum_x += x;
      runs[count-1].sum_x2 += longint'(x) * x;
      runs[count-1].gray_sum += gray[y][x];
      if (gray[y][x] < runs[count-1].gray_min) runs[count-1].gray_min = gray[y][x];
      if (gray[y][x] > runs[count-1].gray_max) runs[count-1].gray_max = gray[y][x];
    end
  endfunction

  function automatic void model_frame(ref bit image[][], ref int gray[][], input int width,
                                      input int height, input int slot);
    int         cur_ids [];
    int         up_ids  [];
    exp_run_t   cur_runs[$ ];
    exp_run_t   up_runs [$ ];
    exp_tally_t tallies [$ ];
    longint     windows;
    for (int y = 0; y < height; y++) begin
      ExpRow row;
      row = new();
      run_ids(image, y, width, height, cur_ids, cur_runs, gray);
      run_ids(image, y - 1, width, height, up_ids, up_runs, gray);
      tallies.delete();
      foreach (up_runs[i]) tallies.push_back('{0, 0});

      for (int c = -1; c < width; c++) begin
        bit a, b, d, e;
        int n;
        a = pixel(image, y - 1, c, width, height);
        b = pixel(image, y - 1, c + 1, width, height);
        d = pixel(image, y, c, width, height);
        e = pixel(image, y, c + 1, width, height);
        n = a + b + d + e;
        if (d || e) begin
          int id;
          id = e ? cur_ids[c+2] : cur_ids[c+1];
          if (n == 1) cur_runs[id].q1++;
          else if (n == 3) cur_runs[id].q3++;
          else if (n == 2 && ((a && e) || (b && d))) cur_runs[id].qd++;
          else if (n == 2) cur_runs[id].q2++;
          if (y == height - 1) begin
            if (d && e) cur_runs[id].q2++;
            else cur_runs[id].q1++;
          end
        end else if (a || b) begin
          int id;
          id = b ? up_ids[c+2] : up_ids[c+1];
          if (a && b) tallies[id].q2++;
          else tallies[id].q1++;
        end
      end

      row.row       = y;
      row.slot      = slot;
      row.first_row = (y == 0);
      row.last_row  = (y == height - 1);
      row.flush     = 1'b0;
      row.width     = width;
      row.runs      = cur_runs;
      row.fg        = new[width];
      for (int x = 0; x < width; x++) row.fg[x] = image[y][x];
      if (y > 0) row.tallies = tallies;
      row.frame_windows = -1;

      if (y == height - 1) begin
        windows = 0;
        for (int wy = 0; wy <= height; wy++) begin
          for (int c = -1; c < width; c++) begin
            int n;
            n = pixel(image, wy - 1, c, width, height) + pixel(image, wy - 1, c + 1, width, height)
                + pixel(image, wy, c, width, height) + pixel(image, wy, c + 1, width, height);
            if (n >= 1 && n <= 3) windows++;
          end
        end
        row.frame_windows = windows;
      end
      expected.push_back(row);
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic bit draw(input pattern_e pattern, input int density, input int x, input int y);
    case (pattern)
      PAT_FULL:      return 1'b1;
      PAT_EMPTY:     return 1'b0;
      PAT_ALTERNATE: return x[0] == 1'b0;
      PAT_CHECKER:   return x[0] ^ y[0];
      PAT_STRIPES:   return (x % 5) < 2;
      PAT_PAIRS:     return (x % 4) < 2 ? y[0] : !y[0];
      // Teeth, a full row, teeth
      PAT_COMB:      return (y % 3 == 1) || x[0] == 1'b0;
      default:       return $urandom_range(99) < density;
    endcase
  endfunction

  function automatic void add_frame(input int width, input int height, input pattern_e pattern,
                                    input int density, input int slot, input int flush_rows);
    bit image         [][];
    int gray          [][];
    int beats_per_row;
    image = new[height];
    gray  = new[height];
    for (int y = 0; y < height; y++) begin
      pattern_e row_pattern;
      image[y]    = new[width];
      gray[y]     = new[width];
      row_pattern = pattern;
      if (pattern == PAT_MIXED) row_pattern = pattern_e'($urandom_range(PAT_COMB));
      for (int x = 0; x < width; x++) begin
        image[y][x] = draw(row_pattern, density, x, y);
        gray[y][x]  = $urandom_range(4095);
      end
    end
    model_frame(image, gray, width, height, slot);

    beats_per_row = (width + LANES - 1) / LANES;
    for (int y = 0; y < height + flush_rows; y++) begin
      for (int b = 0; b < beats_per_row; b++) begin
        usk_beat_t beat;
        beat            = '0;
        beat.beat       = BEAT_W'(b);
        beat.row        = ROW_W'(y);
        beat.slot       = SLOT_W'(slot);
        beat.first_beat = (b == 0);
        beat.last_beat  = (b == beats_per_row - 1);
        beat.first_row  = (y == 0);
        beat.last_row   = (y == height - 1);
        beat.flush      = (y >= height);
        for (int lane = 0; lane < LANES; lane++) begin
          int x;
          x = b * LANES + lane;
          // Lanes outside the frame and flush rows carry random foreground
          if (x < width && y < height) begin
            beat.in_frame[lane] = 1'b1;
            beat.fg[lane]       = image[y][x];
            beat.gray[lane]     = PIX_W'(gray[y][x]);
          end else begin
            beat.in_frame[lane] = (x < width);
            beat.fg[lane]       = $urandom_range(1);
            beat.gray[lane]     = PIX_W'($urandom_range(4095));
          end
        end
        beats.push_back(beat);
      end
      if (y >= height) begin
        ExpRow row;
        row               = new();
        row.row           = y;
        row.slot          = slot;
        row.flush         = 1'b1;
        row.fg            = new[width];
        row.width         = width;
        row.frame_windows = -1;
        expected.push_back(row);
      end
    end
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================
  int     gap_pct;
  int     stall_pct;
  bit     count_stalls;
  int     input_stalls;
  longint accepted;

  initial begin
    bin.valid = 1'b0;
    bin.data  = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) bin.valid = 1'b0;
      if (!bin.valid && beats.size() > 0 && rst_n && $urandom_range(99) >= gap_pct) begin
        bin.valid = 1'b1;
        bin.data  = beats[0];
      end
      #1;
      if (bin.valid && bin.ready) begin
        void'(beats.pop_front());
        accepted++;
        @(posedge clk);
        #1;
        bin.valid = 1'b0;
      end else if (bin.valid && count_stalls && rst_n) begin
        input_stalls++;
      end
    end
  end

  initial begin
    rout.ready = 1'b0;
    forever begin
      @(negedge clk);
      rout.ready = ($urandom_range(99) >= stall_pct);
      #1;
      if (rst_n && rout.valid && rout.ready) check_transfer(rout.data);
    end
  end

  // ===========================================================================
  // Checker of the run stream
  // ===========================================================================
  exp_run_t   got_runs       [ $];
  exp_tally_t got_tallies    [ $];
  exp_run_t   pending;
  bit         pending_open;
  int         last_scan;
  int         last_piece_end;
  bit         sent           [];
  int         verified;
  longint     frame_quads;
  int         errors;
  longint     rows_checked;
  longint     transfers;
  longint     pieces;
  longint     markers;
  int         resets;

  task automatic fail(input string message);
    $display("FAIL %0t %s", $time, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic bit same_run(input exp_run_t a, input exp_run_t b);
    return a.x_start == b.x_start && a.x_end == b.x_end && a.sum_x == b.sum_x
        && a.sum_x2 == b.sum_x2 && a.gray_sum == b.gray_sum && a.gray_min == b.gray_min
        && a.gray_max == b.gray_max && a.q1 == b.q1 && a.q2 == b.q2 && a.q3 == b.q3
        && a.qd == b.qd;
  endfunction

  function automatic string show(input exp_run_t r);
    return $sformatf(
        "[%0d,%0d] sx=%0d sx2=%0d gs=%0d min=%0d max=%0d q=%0d/%0d/%0d/%0d",
        r.x_start,
        r.x_end,
        r.sum_x,
        r.sum_x2,
        r.gray_sum,
        r.gray_min,
        r.gray_max,
        r.q1,
        r.q2,
        r.q3,
        r.qd
    );
  endfunction

  task automatic check_transfer(input usk_runbeat_t t);
    ExpRow row;
    int    scan;
    bit    any_run;
    transfers++;
    if (expected.size() == 0) begin
      fail("transfer with no row expected");
      return;
    end
    row  = expected[0];
    scan = int'(t.scan_col);
    if (sent.size() != row.width) begin
      sent     = new[row.width];
      verified = -1;
    end
    if (t.row != ROW_W'(row.row) || t.slot != SLOT_W'(row.slot) || t.first_row != row.first_row
        || t.last_row != row.last_row || t.flush != row.flush)
      fail($sformatf(
           "row fields: got row %0d slot %0d flags %b%b%b, want row %0d",
           t.row,
           t.slot,
           t.first_row,
           t.last_row,
           t.flush,
           row.row
           ));
    if (scan < last_scan) fail($sformatf("scan column fell from %0d to %0d", last_scan, scan));
    if (scan - last_scan > SCAN_REACH)
      fail($sformatf("no transfer between columns %0d and %0d", last_scan, scan));
    last_scan = scan;

    any_run   = 1'b0;
    for (int i = 0; i < RUN_LANES; i++) begin
      usk_run_t r;
      exp_run_t piece;
      r = t.run[i];
      if (!r.valid) continue;
      any_run = 1'b1;
      if (i == 1 && !t.run[0].valid) fail("run lane 1 without lane 0");
      if (r.x_start > r.x_end || int'(r.x_end) > scan)
        fail($sformatf("run [%0d,%0d] against scan %0d", r.x_start, r.x_end, scan));
      if (r.open && int'(r.x_end) != scan) fail("open piece does not end at the scan column");
      piece = '{
          int'(r.x_start),
          int'(r.x_end),
          longint'(r.sum_x),
          longint'(r.sum_x2),
          longint'(r.gray_sum),
          int'(r.gray_min),
          int'(r.gray_max),
          int'(r.q1),
          int'(r.q2),
          int'(r.q3),
          int'(r.qd)
      };
      if (pending_open) begin
        if (r.head || piece.x_start != pending.x_end + 1) begin
          fail($sformatf("piece %s does not continue %s", show(piece), show(pending)));
        end
        if (piece.x_end - last_piece_end > SCAN_REACH) fail("piece sent too late");
        pending.x_end = piece.x_end;
        pending.sum_x += piece.sum_x;
        pending.sum_x2 += piece.sum_x2;
        pending.gray_sum += piece.gray_sum;
        if (piece.gray_min < pending.gray_min) pending.gray_min = piece.gray_min;
        if (piece.gray_max > pending.gray_max) pending.gray_max = piece.gray_max;
        pending.q1 += piece.q1;
        pending.q2 += piece.q2;
        pending.q3 += piece.q3;
        pending.qd += piece.qd;
      end else begin
        if (!r.head) fail($sformatf("run %s without head", show(piece)));
        pending = piece;
        if (r.open && piece.x_end - piece.x_start >= SCAN_REACH) fail("first piece too late");
      end
      if (r.open) pieces++;
      last_piece_end = piece.x_end;
      pending_open   = r.open;
      if (!r.open) got_runs.push_back(pending);
      for (int x = piece.x_start; x <= piece.x_end && x < row.width; x++) sent[x] = 1'b1;
    end
    if (!any_run && !t.tally[0].valid && !t.row_end) markers++;

    // Every foreground pixel up to the scan column has been sent
    for (int x = verified + 1; x <= scan && x < row.width; x++) begin
      if (row.fg[x] && !sent[x])
        fail($sformatf("row %0d column %0d unsent at scan %0d", row.row, x, scan));
    end
    if (scan > verified) verified = scan;

    for (int i = 0; i < RUN_LANES; i++) begin
      if (!t.tally[i].valid) continue;
      if (i == 1 && !t.tally[0].valid) fail("tally lane 1 without lane 0");
      got_tallies.push_back('{int'(t.tally[i].q1), int'(t.tally[i].q2)});
    end

    if (t.row_end) begin
      if (pending_open) fail("row ends with an open run");
      if (got_runs.size() != row.runs.size())
        fail($sformatf("row %0d: %0d runs, want %0d", row.row, got_runs.size(), row.runs.size()));
      else
        foreach (got_runs[i])
        if (!same_run(got_runs[i], row.runs[i]))
          fail($sformatf(
               "row %0d run %0d: got %s want %s", row.row, i, show(got_runs[i]), show(row.runs[i])
               ));
      if (got_tallies.size() != row.tallies.size())
        fail($sformatf(
             "row %0d: %0d tallies, want %0d", row.row, got_tallies.size(), row.tallies.size()));
      else
        foreach (got_tallies[i])
        if (got_tallies[i] != row.tallies[i])
          fail($sformatf(
               "row %0d tally %0d: got %0d/%0d want %0d/%0d",
               row.row,
               i,
               got_tallies[i].q1,
               got_tallies[i].q2,
               row.tallies[i].q1,
               row.tallies[i].q2
               ));
      foreach (got_runs[i])
      frame_quads += got_runs[i].q1 + got_runs[i].q2 + got_runs[i].q3 + got_runs[i].qd;
      foreach (got_tallies[i]) frame_quads += got_tallies[i].q1 + got_tallies[i].q2;
      if (row.frame_windows >= 0) begin
        if (frame_quads != row.frame_windows)
          fail($sformatf("frame counted %0d windows, want %0d", frame_quads, row.frame_windows));
        frame_quads = 0;
      end
      got_runs.delete();
      got_tallies.delete();
      last_scan      = -1;
      last_piece_end = -1;
      sent.delete();
      rows_checked++;
      void'(expected.pop_front());
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  task automatic drain();
    int guard;
    guard = 0;
    while ((beats.size() > 0 || expected.size() > 0) && guard < WATCHDOG) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= WATCHDOG) fail($sformatf("watchdog: %0d rows left", expected.size()));
  endtask

  task automatic mid_reset();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    beats.delete();
    expected.delete();
    got_runs.delete();
    got_tallies.delete();
    pending_open = 1'b0;
    sent.delete();
    last_scan      = -1;
    last_piece_end = -1;
    frame_quads    = 0;
    resets++;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  task automatic small_frames(input int count);
    for (int i = 0; i < count; i++) begin
      int width;
      width = (i < SMALL_MAX) ? i + 1 : $urandom_range(1, SMALL_MAX);
      add_frame(width, $urandom_range(1, 5), pattern_e'($urandom_range(PAT_MIXED)), $urandom_range(
                100), $urandom_range(SLOTS - 1), $urandom_range(2));
    end
  endtask

  initial begin
    int seed_value;
    gap_pct        = 0;
    stall_pct      = 0;
    count_stalls   = 1'b0;
    errors         = 0;
    last_scan      = -1;
    last_piece_end = -1;
    pending_open   = 1'b0;
    frame_quads    = 0;
    rst_n          = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // Full rate with the output always ready: the input never waits
    count_stalls = 1'b1;
    small_frames(2 * SMALL_MAX);
    add_frame(MAX_WIDTH, 3, PAT_FULL, 0, 0, 1);
    add_frame(MAX_WIDTH, 3, PAT_ALTERNATE, 0, 1, 1);
    add_frame(MAX_WIDTH - 3, 2, PAT_CHECKER, 0, 2, 1);
    add_frame(MAX_WIDTH - 2, 3, PAT_RANDOM, 50, 3, 1);
    add_frame(MAX_WIDTH, 6, PAT_COMB, 0, 0, 1);
    drain();
    count_stalls = 1'b0;
    if (input_stalls != 0) fail($sformatf("input waited %0d cycles", input_stalls));

    // Gaps on the input and stalls on the output
    gap_pct   = 20;
    stall_pct = 40;
    small_frames(2 * SMALL_MAX);
    add_frame(MAX_WIDTH / 4 + 3, 4, PAT_MIXED, 30, 1, 1);
    add_frame(MAX_WIDTH / 2 + 1, 2, PAT_STRIPES, 0, 2, 1);
    drain();

    gap_pct   = 60;
    stall_pct = 80;
    small_frames(SMALL_MAX);
    drain();

    // A wide frame whose last row is followed at once by a narrow frame
    gap_pct   = 0;
    stall_pct = 10;
    add_frame(MAX_WIDTH, 2, PAT_RANDOM, 5, 0, 0);
    add_frame(NARROW, 3, PAT_RANDOM, 40, 1, 0);
    add_frame(MAX_WIDTH, 4, PAT_COMB, 0, 2, 1);
    drain();

    // Resets in mid-traffic, each followed by a beat in the first cycle
    for (int i = 0; i < 4; i++) begin
      gap_pct   = 10 * i;
      stall_pct = 20 * i;
      small_frames(SMALL_MAX);
      repeat ($urandom_range(50, 3000)) @(posedge clk);
      mid_reset();
    end
    small_frames(SMALL_MAX);
    drain();

    $display("%0d rows, %0d transfers, %0d pieces, %0d markers, %0d beats, %0d resets",
             rows_checked, transfers, pieces, markers, accepted, resets);
    if (errors == 0) $display("PASS usk_run_encoder_tb");
    else $error("FAIL usk_run_encoder_tb: %0d errors", errors);
    $finish;
  end

endmodule
