// =============================================================================
// usk_tb_pkg.sv : frame jobs, image patterns and expected results
// =============================================================================

package usk_tb_pkg;
  import usk_ref_pkg::*;

  // ===========================================================================
  // Fixed values
  // ===========================================================================
  localparam int CAMERAS = 4;
  localparam int SETS = 8;
  localparam int FG_LOW = 2048;
  localparam int FG_HIGH = 4095;

  // Error codes of the log
  localparam int ERR_SHORT_LINE = 1;
  localparam int ERR_LONG_LINE = 2;
  localparam int ERR_NO_SOF = 3;
  localparam int ERR_EARLY_SOF = 4;
  localparam int ERR_EXTRA_LINE = 5;
  localparam int ERR_TIMEOUT = 6;
  localparam int ERR_ECC_DOUBLE = 7;
  localparam int ERR_RING_FULL = 9;
  localparam int ERR_SLVERR = 10;
  localparam int ERR_DECERR = 11;
  localparam int ERR_STRAY_RESP = 12;
  localparam int ERR_LIMG_FULL = 14;

  // Kinds of memory area the memory model checks
  localparam int AREA_IMAGE = 1;
  localparam int AREA_REMAP = 2;
  localparam int AREA_FINAL = 3;
  localparam int ERR_RESTART_DROP = 15;

  // Relabel cases the tests reach, for the cover points
  typedef enum int {
    RELABEL_ABORT_QUEUED,
    RELABEL_ABORT_RUNNING,
    RELABEL_ADJACENT_KEPT,
    RELABEL_SHARED_REMAP,
    RELABEL_IMAGE_ON_REMAP,
    RELABEL_OTHER_CAMERA,
    RELABEL_READ_SLVERR,
    RELABEL_READ_DECERR,
    RELABEL_WRITE_SLVERR,
    RELABEL_WRITE_DECERR,
    RELABEL_IDS_AT_LIMIT,
    RELABEL_IDS_OVER_LIMIT,
    RELABEL_SAME_BANK,
    RELABEL_FULL_RATE,
    RELABEL_RESET_MID_JOB
  } relabel_e;

  typedef enum int {
    FAULT_NONE,
    FAULT_SHORT,
    FAULT_LONG,
    FAULT_NO_SOF,
    FAULT_EARLY_SOF,
    FAULT_STALL,
    FAULT_EXTRA
  } fault_e;

  typedef struct {
    int code;
    int camera;
    int seq;
    int detail;
    bit any_seq;
    bit any_detail;
    bit any_camera;
  } err_entry_t;

  // ===========================================================================
  // One frame as a camera sends it
  // ===========================================================================
  class usk_tb_frame;
    int unsigned            camera;
    int unsigned            set;
    int unsigned            seq;
    usk_ref_ctx             ctx;
    int unsigned            width;
    int unsigned            height;
    bit              [11:0] gray                  [];

    // Protocol fault, at line fault_row after fault_beats beats of that line
    fault_e                 fault                            = FAULT_NONE;
    int unsigned            fault_row                        = 0;
    int unsigned            fault_beats                      = 0;
    int unsigned            fault_cycles                     = 0;
    bit                     send_rest                        = 0;

    // Blanking in cycles
    int unsigned            hblank_min                       = 32;
    int unsigned            hblank_max                       = 48;
    int unsigned            vblank                           = 40;
    int unsigned            gap_percent                      = 0;

    // Hold the first beat until released, for set switches
    bit                     hold                             = 0;
    bit                     release_start                    = 0;

    // Filled by the camera and the scoreboard
    bit                     started                          = 0;
    bit                     sent                             = 0;
    longint unsigned        beat_time             [];
    bit                     commits                          = 1;
    bit                     may_drop                         = 0;
    bit                     must_drop                        = 0;
    bit                     ecc_tolerant                     = 0;
    // Injection armed while the frame runs, memory -1 for none
    int                     inject_memory                    = -1;
    bit                     inject_double                    = 0;
    int                     poisoned                         = 0;
    // A poisoned record makes the frame's IDs untrusted, with the label image
    // not valid and the remap table all 0xFFFF
    bit                     limg_poisoned                    = 0;
    usk_ref_frame           model;
    // Frame-end record as the scoreboard found it
    bit                     end_checked                      = 0;
    usk_ref_end_t           end_seen;
    bit                     have_scipy                       = 0;
    string                  name                             = "";
    longint                 scipy                 [$ ] [20];
    longint unsigned        scipy_fg;

    // Label image and remap areas given to the frame, -1 without them
    bit                     limg_on                          = 0;
    longint unsigned        limg_base                        = 0;
    longint unsigned        limg_stride                      = 0;
    longint unsigned        remap_base                       = 0;
    int                     limg_area                        = -1;
    int                     remap_area                       = -1;
    // A later frame writes over the areas, so only the frame-end record is checked
    bit                     limg_overwritten                 = 0;

    // Relabel job: final image area, the outcomes allowed, and what was seen
    bit                     relabel_on                       = 0;
    longint unsigned        final_base                       = 0;
    longint unsigned        final_stride                     = 0;
    int                     final_area                       = -1;
    int unsigned            relabel_allowed                  = 0;
    bit                     relabel_published                = 0;
    bit                     relabel_ended                    = 0;
    int                     relabel_outcome                  = -1;
    longint unsigned        relabel_end_time                 = 0;
    bit                     relabel_checked                  = 0;
    bit                     relabel_queued_aborted           = 0;
    usk_tb_frame            relabel_overwriter               = null;
    int                     relabel_resp                     = 0;
    longint unsigned        ids_seen                         = 0;
    usk_ref_comp_t          published             [$ ];

    function new(int unsigned camera, int unsigned set, usk_ref_ctx ctx);
      this.camera = camera;
      this.set    = set;
      this.ctx    = ctx.copy();
      width       = ctx.frame_width();
      height      = ctx.frame_height();
      gray        = new[width * height];
    endfunction

    function int unsigned beats_per_line();
      return (width + 3) / 4;
    endfunction

    // Pixel value on the wire; pixels past the width carry junk
    function bit [11:0] pixel(int x, int y);
      if (x >= int'(width)) return 12'($urandom_range(4095, 0));
      return gray[y*width+x];
    endfunction

    // ---------------------------------------------------------------------
    // Patterns
    // ---------------------------------------------------------------------
    function void put(int x, int y, bit fg);
      if (x < 0 || y < 0 || x >= int'(width) || y >= int'(height)) return;
      gray[y*width+x] = fg ? 12'(FG_LOW + $urandom_range(FG_HIGH - FG_LOW, 0)) :
          12'($urandom_range(FG_LOW - 1, 0));
    endfunction

    function void fill_random(int unsigned percent);
      for (int y = 0; y < int'(height); y++)
      for (int x = 0; x < int'(width); x++) put(x, y, $urandom_range(99, 0) < percent);
    endfunction

    // Random rectangles and lines, so components span rows and beats
    function void fill_blobs(int unsigned count);
      fill_random(0);
      repeat (count) begin
        int x0;
        int y0;
        int bw;
        int bh;
        x0 = $urandom_range(width - 1, 0);
        y0 = $urandom_range(height - 1, 0);
        bw = $urandom_range(12, 1);
        bh = $urandom_range(6, 1);
        for (int y = y0; y < y0 + bh; y++)
        for (int x = x0; x < x0 + bw; x++) if ($urandom_range(9, 0) != 0) put(x, y, 1);
      end
    endfunction

    // Gray values over the whole range, for the LUT and threshold windows
    function void fill_gray();
      foreach (gray[i]) gray[i] = 12'($urandom_range(4095, 0));
    endfunction

    // Tilted ramp with noise, so the neighborhood sources vary smoothly
    function void fill_ramp(int slope_x, int slope_y, int unsigned noise);
      int base;
      base = $urandom_range(4095, 0);
      for (int y = 0; y < int'(height); y++) begin
        for (int x = 0; x < int'(width); x++) begin
          int value;
          value = (base + slope_x * x + slope_y * y + int'($urandom_range(noise, 0))) % 4096;
          if (value < 0) value += 4096;
          gray[y*width+x] = 12'(value);
        end
      end
    endfunction

    // Teeth of one pixel on every other column, joined by a bar at the bottom
    function void fill_comb();
      for (int y = 0; y < int'(height); y++)
      for (int x = 0; x < int'(width); x++)
      put(x, y, (y == int'(height) - 1) || (x % 2 == 0 && y % 4 != 3));
    endfunction

    function void fill_checker();
      for (int y = 0; y < int'(height); y++)
      for (int x = 0; x < int'(width); x++) put(x, y, (x + y) % 2 == 0);
    endfunction

    // Nested square spirals, one per 2*height columns
    function void fill_spiral();
      int size;
      size = height;
      fill_random(0);
      for (int base = 0; base + size <= int'(width); base += size + 1) begin
        int x0;
        int y0;
        int x1;
        int y1;
        x0 = base;
        y0 = 0;
        x1 = base + size - 1;
        y1 = size - 1;
        while (x0 <= x1 && y0 <= y1) begin
          for (int x = x0; x <= x1; x++) put(x, y0, 1);
          for (int y = y0; y <= y1; y++) put(x1, y, 1);
          for (int x = x0; x <= x1; x++) put(x, y1, 1);
          for (int y = y0 + 2; y <= y1; y++) put(x0, y, 1);
          x0 += 2;
          y0 += 2;
          x1 -= 2;
          y1 -= 2;
          if (x0 <= x1) put(x0 - 1, y0, 1);
        end
      end
    endfunction

    // Steps of one-pixel bars, each touching the next one row down, so merges chain
    function void fill_staircase();
      fill_random(0);
      for (int y = 0; y < int'(height); y++)
      for (int x = 0; x < int'(width); x++)
      put(x, y, (x / 3) % int'(height) == y || (y == int'(height) - 1 && x % 5 == 0));
    endfunction

    // Dust that completes early and frees labels, then U shapes whose arms
    // enclose newer specks and merge at the bottom
    function void fill_u_recycle();
      int arm;
      fill_random(0);
      for (int y = 0; y < 3 && y < int'(height); y++)
      for (int x = 0; x < int'(width); x += 2) put(x, y, y % 2 == 0);
      arm = 4;
      for (int base = 0; base + 12 <= int'(width); base += 14) begin
        for (int y = arm; y < int'(height); y++) begin
          put(base, y, 1);
          put(base + 11, y, 1);
          if (y == int'(height) - 1) for (int x = base; x <= base + 11; x++) put(x, y, 1);
          else if (y > arm && (y - arm) % 2 == 0)
            for (int x = base + 2; x <= base + 9; x += 3) put(x, y, 1);
        end
      end
    endfunction

    // One pixel every step_x columns on every step_y rows
    function void fill_dust(int step_x, int step_y);
      fill_random(0);
      for (int y = 0; y < int'(height); y += step_y)
      for (int x = 0; x < int'(width); x += step_x) put(x, y, 1);
    endfunction

    // Teeth on every other column, tooth j starting on row j mod starts, all
    // joined by a bar on the last row, so their IDs are scattered
    function void fill_comb_scattered(int starts);
      fill_random(0);
      for (int y = 0; y < int'(height); y++)
      for (int x = 0; x < int'(width); x++)
      put(x, y, (y == int'(height) - 1) || (x % 2 == 0 && y >= (x / 2) % starts));
    endfunction

    // Foreground with a gray value that follows the position, cheaper than
    // put() on frames of millions of pixels
    function void mark(int x, int y);
      if (x < 0 || y < 0 || x >= int'(width) || y >= int'(height)) return;
      gray[y*width+x] = 12'(FG_LOW + (x * 7 + y * 13) % (FG_HIGH - FG_LOW + 1));
    endfunction

    function void clear();
      for (int y = 0; y < int'(height); y++)
      for (int x = 0; x < int'(width); x++) gray[y*width+x] = 12'((x * 5 + y * 3) % FG_LOW);
    endfunction

    // Error injection frame of 128 x 40, mirrored when asked. Its merged
    // labels are looked up again on the rows below each merge.
    function void fill_inject(bit mirror, int unsigned specks);
      clear();

      // U whose younger arm goes on below the run that joins the arms
      for (int y = 0; y < 30; y++) inject_mark(37, y, mirror);
      for (int y = 2; y < 40; y++)
      for (int x = 1; x <= (y < 30 ? 3 : 2); x++) inject_mark(x, y, mirror);
      for (int x = 4; x <= 37; x++) inject_mark(x, 30, mirror);

      // Smaller U inside, with specks
      for (int y = 4; y < 21; y++) begin
        inject_mark(8, y, mirror);
        inject_mark(30, y, mirror);
      end
      for (int x = 8; x <= 30; x++) inject_mark(x, 21, mirror);
      for (int y = 22; y < 28; y++) inject_mark(19, y, mirror);
      for (int y = 6; y < 18; y += 3) for (int x = 12; x <= 26; x += 4) inject_mark(x, y, mirror);

      // Teeth each older than the one on their left, joined pairwise by
      // seven runs of one row, with a stem under each run
      for (int k = 0; k < 8; k++)
      for (int y = 9 - k; y < 20; y++) inject_mark(44 + 4 * k, y, mirror);
      for (int k = 0; k < 7; k++) begin
        for (int x = 45 + 4 * k; x <= 47 + 4 * k; x++) inject_mark(x, 20, mirror);
        for (int y = 21; y < 25; y++) inject_mark(46 + 4 * k, y, mirror);
      end
      for (int x = 46; x <= 70; x++) inject_mark(x, 25, mirror);
      for (int y = 26; y < 32; y++) inject_mark(58, y, mirror);

      // The same teeth under one bar, with checkerboard rows below
      for (int k = 0; k < 8; k++)
      for (int y = 8 - k; y < 21; y++) inject_mark(88 + 4 * k, y, mirror);
      for (int x = 86; x <= 120; x++) inject_mark(x, 21, mirror);
      for (int y = 22; y < 26; y++)
      for (int x = 86; x <= 120; x++) if ((x + y) % 2 == 0) inject_mark(x, y, mirror);
      for (int y = 26; y < 40; y++) inject_mark(100, y, mirror);

      // Specks
      repeat (specks)
      inject_mark(44 + 2 * $urandom_range(20, 0), 34 + 2 * $urandom_range(2, 0), mirror);
    endfunction

    function void inject_mark(int x, int y, bit mirror);
      mark(mirror ? int'(width) - 1 - x : x, y);
    endfunction

    // Tooth k starts on row steps - 1 - k, so each tooth is older than the one
    // on its left, and the pixels between the teeth on row steps chain
    // steps - 1 merges. The stems below them look up every label of the chain.
    // Split, only the first label is looked up, by one pixel, and the dense
    // rows are stripes of their own after an empty row, so no row below adds
    // to the chain's component.
    function void fill_stair_chain(int steps, int dense, bit split);
      clear();
      for (int k = 0; k < steps; k++) for (int y = steps - 1 - k; y < steps; y++) mark(2 * k, y);
      for (int k = 0; k + 1 < steps; k++) mark(2 * k + 1, steps);
      if (split) begin
        mark(1, steps + 1);
        for (int y = steps + 3; y < steps + 3 + dense; y++)
        for (int x = 0; x < int'(width); x += 2) mark(x, y);
      end else begin
        for (int y = steps + 1; y <= steps + dense; y++)
        for (int k = 0; k + 1 < steps; k++) mark(2 * k + 1, y);
      end
    endfunction

    // Directed image from the case folder: a "W H" line, then rows of . and #
    function void load_case(string rows[$]);
      for (int y = 0; y < int'(height); y++) begin
        for (int x = 0; x < int'(width); x++) begin
          if (rows[y][x] == "#") gray[y*width+x] = 12'(2048 + (x * 7 + y * 13) % 2048);
          else gray[y*width+x] = 12'((x * 5 + y * 3) % 2048);
        end
      end
    endfunction

    // ---------------------------------------------------------------------
    // Expected result
    // ---------------------------------------------------------------------
    function void build_model();
      bit [15:0] status;
      model = new(ctx, camera, set, seq);
      foreach (gray[i]) model.gray[i] = gray[i];
      status = 0;
      case (fault)
        FAULT_SHORT: begin
          status[ST_SHORT_LINE] = 1;
          model.set_cut(fault_row, 4 * fault_beats);
        end
        FAULT_LONG: status[ST_LONG_LINE] = 1;
        FAULT_EARLY_SOF: begin
          status[ST_EARLY_SOF] = 1;
          model.set_cut(fault_row, 0);
        end
        FAULT_STALL: begin
          status[ST_TIMEOUT] = 1;
          model.set_cut(fault_row, 4 * fault_beats);
        end
        default:    ;
      endcase
      model.status_in = status;
      model.compute();
      if (inject_memory >= 0) model.allow_injection(inject_memory, inject_double);
    endfunction
  endclass

  // ===========================================================================
  // Run encoder input
  // ===========================================================================
  // One frame as the run encoder takes it: the cycle each row's last beat is
  // accepted, the cycles each row's beats wait there, and with beat times on,
  // the cycle of every beat
  class usk_tb_encoder_frame;
    int unsigned     slot;
    longint unsigned row_end[int];
    longint unsigned held[int];
    longint unsigned beat_time[int];

    function new(int unsigned slot);
      this.slot = slot;
    endfunction
  endclass

  function automatic int encoder_key(int unsigned row, int unsigned beat);
    return int'(row) * 2048 + int'(beat);
  endfunction

  // Filled by the probe bound into the run encoder
  bit encoder_probed = 0;
  bit encoder_beat_times = 0;
  usk_tb_encoder_frame encoder_frames[$];
  longint unsigned encoder_held = 0;

  // ===========================================================================
  // Labeler rows
  // ===========================================================================
  // One row as the sweep took it, from its start to the next row's start:
  // all its cycles, the cycles that took input events and the cycles that
  // waited for an event. The rest is the row's own overhead.
  typedef struct {
    longint unsigned period;
    longint unsigned takes;
    longint unsigned waits;
  } usk_tb_label_row_t;

  // Filled by the probe bound into the labeler
  bit label_probed = 0;
  usk_tb_label_row_t label_rows[$];

  // ===========================================================================
  // Case files
  // ===========================================================================
  function automatic bit read_case(string path, output int unsigned w, output int unsigned h,
                                   output string rows[$]);
    int    fd;
    int    n;
    string line;
    rows.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    n = $fscanf(fd, "%d %d\n", w, h);
    if (n != 2) begin
      $fclose(fd);
      return 0;
    end
    for (int y = 0; y < int'(h); y++) begin
      n = $fgets(line, fd);
      rows.push_back(line);
    end
    $fclose(fd);
    return 1;
  endfunction

  // Expected records written by the script, one component per line
  function automatic bit read_expected(string path, ref longint recs[$][20],
                                       output longint unsigned fg);
    int     fd;
    int     n;
    int     w;
    int     h;
    int     count;
    longint values[20];
    recs.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    n = $fscanf(fd, "%d %d %d %d\n", w, h, fg, count);
    for (int i = 0; i < count; i++) begin
      for (int k = 0; k < 20; k++) n = $fscanf(fd, "%d", values[k]);
      recs.push_back(values);
    end
    $fclose(fd);
    return 1;
  endfunction

  // Script record against a seen record; empty when they agree
  function automatic string scipy_diff(usk_ref_comp_t seen, longint e[20], bit check_gray);
    string s;
    s = "";
    if (seen.area != e[0]) s = {s, $sformatf(" area %0d/%0d", seen.area, e[0])};
    if (seen.x_min != e[1]) s = {s, $sformatf(" x_min %0d/%0d", seen.x_min, e[1])};
    if (seen.x_max != e[2]) s = {s, $sformatf(" x_max %0d/%0d", seen.x_max, e[2])};
    if (seen.y_min != e[3]) s = {s, $sformatf(" y_min %0d/%0d", seen.y_min, e[3])};
    if (seen.y_max != e[4]) s = {s, $sformatf(" y_max %0d/%0d", seen.y_max, e[4])};
    if (seen.sum_x != e[5]) s = {s, $sformatf(" sum_x %0d/%0d", seen.sum_x, e[5])};
    if (seen.sum_y != e[6]) s = {s, $sformatf(" sum_y %0d/%0d", seen.sum_y, e[6])};
    if (seen.sum_x2 != e[7]) s = {s, $sformatf(" sum_x2 %0d/%0d", seen.sum_x2, e[7])};
    if (seen.sum_y2 != e[8]) s = {s, $sformatf(" sum_y2 %0d/%0d", seen.sum_y2, e[8])};
    if (seen.sum_xy != e[9]) s = {s, $sformatf(" sum_xy %0d/%0d", seen.sum_xy, e[9])};
    if (seen.span_xpy != e[10]) s = {s, $sformatf(" span_xpy %0d/%0d", seen.span_xpy, e[10])};
    if (seen.span_xmy != e[11]) s = {s, $sformatf(" span_xmy %0d/%0d", seen.span_xmy, e[11])};
    if (seen.quad_corner != e[12])
      s = {s, $sformatf(" quad_corner %0d/%0d", seen.quad_corner, e[12])};
    if (seen.quad_edge != e[13]) s = {s, $sformatf(" quad_edge %0d/%0d", seen.quad_edge, e[13])};
    if (seen.quad_diag != e[14]) s = {s, $sformatf(" quad_diag %0d/%0d", seen.quad_diag, e[14])};
    if (seen.euler != e[15]) s = {s, $sformatf(" euler %0d/%0d", seen.euler, e[15])};
    if (seen.flags[2] != e[16][0]) s = {s, $sformatf(" border %0d/%0d", seen.flags[2], e[16])};
    // The script gives the gray fields of a build with GRAY_STATS, and they
    // read 0 in a build without it
    if (check_gray) begin
      longint gray_min;
      longint gray_max;
      longint gray_sum;
      gray_min = STATS_BUILT ? e[17] : 0;
      gray_max = STATS_BUILT ? e[18] : 0;
      gray_sum = STATS_BUILT ? e[19] : 0;
      if (seen.gray_min != gray_min)
        s = {s, $sformatf(" gray_min %0d/%0d", seen.gray_min, gray_min)};
      if (seen.gray_max != gray_max)
        s = {s, $sformatf(" gray_max %0d/%0d", seen.gray_max, gray_max)};
      if (seen.gray_sum != gray_sum)
        s = {s, $sformatf(" gray_sum %0d/%0d", seen.gray_sum, gray_sum)};
    end
    return s;
  endfunction

endpackage
