// =============================================================================
// core_model_pkg.sv : images, run stream model and expected records
// =============================================================================

package core_model_pkg;
  import usk_pkg::*;

  // ===========================================================================
  // Frames
  // ===========================================================================
  class core_frame;
    string       name;
    int          width;
    int          height;
    bit          fg            [];
    int unsigned gray          [];
    int          area_min;
    int          area_max;
    bit          border_remove;
    int          cam;
    int          set;
    int          seq;
    int          slot;
    // Rows of background sent after the frame before the next one starts
    int          gap_rows;

    function new(string name, int width, int height);
      this.name     = name;
      this.width    = width;
      this.height   = height;
      fg            = new[width * height];
      gray          = new[width * height];
      area_min      = 0;
      area_max      = 0;
      border_remove = 1'b0;
      cam           = 0;
      set           = 0;
      seq           = 0;
      slot          = 0;
      gap_rows      = 0;
      foreach (gray[i]) gray[i] = $urandom_range(4095);
    endfunction

    function bit pixel(int x, int y);
      if (x < 0 || y < 0 || x >= width || y >= height) return 1'b0;
      return fg[y*width+x];
    endfunction

    function void put(int x, int y, bit value = 1'b1);
      if (x < 0 || y < 0 || x >= width || y >= height) return;
      fg[y*width+x] = value;
    endfunction

    function void rect(int x0, int y0, int x1, int y1, bit value = 1'b1);
      for (int y = y0; y <= y1; y++) for (int x = x0; x <= x1; x++) put(x, y, value);
    endfunction

    function void random_fill(int percent);
      foreach (fg[i]) fg[i] = ($urandom_range(99) < percent);
    endfunction

    function longint count_fg();
      longint n = 0;
      foreach (fg[i]) n += fg[i];
      return n;
    endfunction

    function void show();
      for (int y = 0; y < height; y++) begin
        string line = "";
        for (int x = 0; x < width; x++) line = {line, pixel(x, y) ? "#" : "."};
        $display("  %s", line);
      end
    endfunction
  endclass

  // ===========================================================================
  // Independent 8-connected labeling
  // ===========================================================================
  typedef struct {
    longint area;
    longint x_min;
    longint x_max;
    longint y_min;
    longint y_max;
    longint gray_sum;
    longint gray_min;
    longint gray_max;
    longint sum_x;
    longint sum_y;
    longint sum_x2;
    longint sum_y2;
    longint sum_xy;
    longint xpy_min;
    longint xpy_max;
    longint xmy_min;
    longint xmy_max;
    longint q1;
    longint q2;
    longint q3;
    longint qd;
  } comp_t;

  function automatic int find_root(ref int parent[], input int i);
    while (parent[i] != i) begin
      parent[i] = parent[parent[i]];
      i         = parent[i];
    end
    return i;
  endfunction

  function automatic void join_sets(ref int parent[], input int a, input int b);
    int ra = find_root(parent, a);
    int rb = find_root(parent, b);
    if (ra < rb) parent[rb] = ra;
    else if (rb < ra) parent[ra] = rb;
  endfunction

  // Components in order of their first pixel in raster order
  function automatic void label_frame(core_frame f, ref comp_t comps[$]);
    int parent       [];
    int comp_of      [];
    int w = f.width;
    int h = f.height;
    parent  = new[w * h];
    comp_of = new[w * h];
    comps.delete();

    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        int i = y * w + x;
        parent[i] = i;
        if (!f.pixel(x, y)) continue;
        if (f.pixel(x - 1, y)) join_sets(parent, i, i - 1);
        if (f.pixel(x - 1, y - 1)) join_sets(parent, i, i - w - 1);
        if (f.pixel(x, y - 1)) join_sets(parent, i, i - w);
        if (f.pixel(x + 1, y - 1)) join_sets(parent, i, i - w + 1);
      end
    end

    // Pixel features
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        int     i = y * w + x;
        int     root;
        longint g;
        if (!f.pixel(x, y)) continue;
        root = find_root(parent, i);
        if (root == i) begin
          comp_t c;
          c          = '{default: 0};
          c.x_min    = x;
          c.x_max    = x;
          c.y_min    = y;
          c.y_max    = y;
          c.gray_min = 4095;
          c.xpy_min  = x + y;
          c.xpy_max  = x + y;
          c.xmy_min  = x - y;
          c.xmy_max  = x - y;
          comp_of[i] = comps.size();
          comps.push_back(c);
        end
        comp_of[i] = comp_of[root];
        g          = f.gray[i];
        begin
          int k = comp_of[i];
          comps[k].area++;
          if (x < comps[k].x_min) comps[k].x_min = x;
          if (x > comps[k].x_max) comps[k].x_max = x;
          if (y < comps[k].y_min) comps[k].y_min = y;
          if (y > comps[k].y_max) comps[k].y_max = y;
          comps[k].gray_sum += g;
          if (g < comps[k].gray_min) comps[k].gray_min = g;
          if (g > comps[k].gray_max) comps[k].gray_max = g;
          comps[k].sum_x += x;
          comps[k].sum_y += y;
          comps[k].sum_x2 += longint'(x) * x;
          comps[k].sum_y2 += longint'(y) * y;
          comps[k].sum_xy += longint'(x) * y;
          if (x + y < comps[k].xpy_min) comps[k].xpy_min = x + y;
          if (x + y > comps[k].xpy_max) comps[k].xpy_max = x + y;
          if (x - y < comps[k].xmy_min) comps[k].xmy_min = x - y;
          if (x - y > comps[k].xmy_max) comps[k].xmy_max = x - y;
        end
      end
    end

    // Bit quads over the padded frame
    for (int wy = -1; wy < h; wy++) begin
      for (int wx = -1; wx < w; wx++) begin
        bit a = f.pixel(wx, wy);
        bit b = f.pixel(wx + 1, wy);
        bit c = f.pixel(wx, wy + 1);
        bit d = f.pixel(wx + 1, wy + 1);
        int n = a + b + c + d;
        int k;
        if (n == 0 || n == 4) continue;
        if (a) k = comp_of[wy*w+wx];
        else if (b) k = comp_of[wy*w+wx+1];
        else if (c) k = comp_of[(wy+1)*w+wx];
        else k = comp_of[(wy+1)*w+wx+1];
        if (n == 1) comps[k].q1++;
        else if (n == 3) comps[k].q3++;
        else if ((a && d) || (b && c)) comps[k].qd++;
        else comps[k].q2++;
      end
    end
  endfunction

  function automatic bit on_border(comp_t c, core_frame f);
    return c.x_min == 0 || c.x_max == f.width - 1 || c.y_min == 0 || c.y_max == f.height - 1;
  endfunction

  function automatic bit filtered_out(comp_t c, core_frame f);
    if (c.area < f.area_min) return 1'b1;
    if (f.area_max != 0 && c.area > f.area_max) return 1'b1;
    if (f.border_remove && on_border(c, f)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic usk_comp_rec_t make_record(comp_t c, core_frame f);
    usk_comp_rec_t r;
    r              = '0;
    r.flags.kind   = KIND_COMPONENT;
    r.flags.border = on_border(c, f);
    r.area         = 27'(c.area);
    r.x_min        = 13'(c.x_min);
    r.x_max        = 13'(c.x_max);
    r.y_min        = 13'(c.y_min);
    r.y_max        = 13'(c.y_max);
    r.gray_min     = GRAY_STATS ? 12'(c.gray_min) : '0;
    r.gray_max     = GRAY_STATS ? 12'(c.gray_max) : '0;
    r.gray_sum     = GRAY_STATS ? 38'(c.gray_sum) : '0;
    r.sum_x        = 38'(c.sum_x);
    r.sum_y        = 38'(c.sum_y);
    r.sum_x2       = 51'(c.sum_x2);
    r.sum_y2       = 51'(c.sum_y2);
    r.sum_xy       = 50'(c.sum_xy);
    r.span_xpy     = 14'(c.xpy_max - c.xpy_min);
    r.span_xmy     = 14'(c.xmy_max - c.xmy_min);
    r.quad_corner  = 27'(c.q1 + c.q3);
    r.quad_edge    = 27'(c.q2);
    r.quad_diag    = 27'(c.qd);
    r.euler        = 26'((c.q1 - c.q3 - 2 * c.qd) / 4);
    return r;
  endfunction

  // Field by field differences, empty when equal
  function automatic string record_diff(usk_comp_rec_t seen, usk_comp_rec_t want);
    string s = "";
    if (seen.flags != want.flags) s = {s, $sformatf(" flags %02h/%02h", seen.flags, want.flags)};
    if (seen.area != want.area) s = {s, $sformatf(" area %0d/%0d", seen.area, want.area)};
    if (seen.x_min != want.x_min) s = {s, $sformatf(" x_min %0d/%0d", seen.x_min, want.x_min)};
    if (seen.x_max != want.x_max) s = {s, $sformatf(" x_max %0d/%0d", seen.x_max, want.x_max)};
    if (seen.y_min != want.y_min) s = {s, $sformatf(" y_min %0d/%0d", seen.y_min, want.y_min)};
    if (seen.y_max != want.y_max) s = {s, $sformatf(" y_max %0d/%0d", seen.y_max, want.y_max)};
    if (seen.gray_min != want.gray_min)
      s = {s, $sformatf(" gray_min %0d/%0d", seen.gray_min, want.gray_min)};
    if (seen.gray_max != want.gray_max)
      s = {s, $sformatf(" gray_max %0d/%0d", seen.gray_max, want.gray_max)};
    if (seen.gray_sum != want.gray_sum)
      s = {s, $sformatf(" gray_sum %0d/%0d", seen.gray_sum, want.gray_sum)};
    if (seen.sum_x != want.sum_x) s = {s, $sformatf(" sum_x %0d/%0d", seen.sum_x, want.sum_x)};
    if (seen.sum_y != want.sum_y) s = {s, $sformatf(" sum_y %0d/%0d", seen.sum_y, want.sum_y)};
    if (seen.sum_x2 != want.sum_x2) s = {s, $sformatf(" sum_x2 %0d/%0d", seen.sum_x2, want.sum_x2)};
    if (seen.sum_y2 != want.sum_y2) s = {s, $sformatf(" sum_y2 %0d/%0d", seen.sum_y2, want.sum_y2)};
    if (seen.sum_xy != want.sum_xy) s = {s, $sformatf(" sum_xy %0d/%0d", seen.sum_xy, want.sum_xy)};
    if (seen.span_xpy != want.span_xpy)
      s = {s, $sformatf(" span_xpy %0d/%0d", seen.span_xpy, want.span_xpy)};
    if (seen.span_xmy != want.span_xmy)
      s = {s, $sformatf(" span_xmy %0d/%0d", seen.span_xmy, want.span_xmy)};
    if (seen.quad_corner != want.quad_corner)
      s = {s, $sformatf(" quad_corner %0d/%0d", seen.quad_corner, want.quad_corner)};
    if (seen.quad_edge != want.quad_edge)
      s = {s, $sformatf(" quad_edge %0d/%0d", seen.quad_edge, want.quad_edge)};
    if (seen.quad_diag != want.quad_diag)
      s = {s, $sformatf(" quad_diag %0d/%0d", seen.quad_diag, want.quad_diag)};
    if (seen.euler != want.euler) s = {s, $sformatf(" euler %0d/%0d", seen.euler, want.euler)};
    return s;
  endfunction

  function automatic string record_text(usk_comp_rec_t r);
    return $sformatf(
        "area %0d box x %0d..%0d y %0d..%0d quads %0d/%0d/%0d euler %0d flags %02h",
        r.area,
        r.x_min,
        r.x_max,
        r.y_min,
        r.y_max,
        r.quad_corner,
        r.quad_edge,
        r.quad_diag,
        r.euler,
        r.flags
    );
  endfunction

  // ===========================================================================
  // Run encoder model
  // ===========================================================================
  // A transfer and the beat of its row in which the encoder could send it
  typedef struct {
    usk_runbeat_t data;
    int           beat;
  } xfer_t;

  // An open run is sent as a piece with every transfer unless lazy is set.
  // Lazy pieces wait for the MARKER_BEATS limit, so tallies can run ahead of
  // the scan column.
  typedef struct {
    bit lazy;
    int piece_pct;
    int marker_pct;
  } enc_opts_t;

  function automatic usk_run_t make_piece(core_frame f, int y, int x0, int x1, bit head, bit open,
                                          ref longint cq1[], ref longint cq2[], ref longint cq3[],
                                          ref longint cqd[]);
    usk_run_t r;
    longint   sum_x = 0;
    longint   sum_x2 = 0;
    longint   gsum = 0;
    int       gmin = 4095;
    int       gmax = 0;
    longint   q1 = 0;
    longint   q2 = 0;
    longint   q3 = 0;
    longint   qd = 0;
    for (int x = x0; x <= x1; x++) begin
      int g = f.gray[y*f.width+x];
      sum_x += x;
      sum_x2 += longint'(x) * x;
      gsum += g;
      if (g < gmin) gmin = g;
      if (g > gmax) gmax = g;
      q1 += cq1[x];
      q2 += cq2[x];
      q3 += cq3[x];
      qd += cqd[x];
    end
    r          = '0;
    r.valid    = 1'b1;
    r.head     = head;
    r.open     = open;
    r.x_start  = COL_W'(x0);
    r.x_end    = COL_W'(x1);
    r.sum_x    = RUN_SUMX_W'(sum_x);
    r.sum_x2   = RUN_SUMX2_W'(sum_x2);
    r.gray_sum = RUN_GSUM_W'(gsum);
    r.gray_min = PIX_W'(gmin);
    r.gray_max = PIX_W'(gmax);
    r.q1       = RUN_QUAD_W'(q1);
    r.q2       = RUN_QUAD_W'(q2);
    r.q3       = RUN_QUAD_W'(q3);
    r.qd       = RUN_QUAD_W'(qd);
    return r;
  endfunction

  // One row of the frame, or flush row number flush_index after it. Returns the
  // number of windows counted, for the model's own check.
  function automatic longint encode_row(core_frame f, int y, bit flush, int flush_index,
                                        enc_opts_t opts, ref xfer_t out[$]);
    int           w = f.width;
    int           beats = (w + 3) / 4;
    bit           cur                 [];
    bit           up                  [];
    int           cur_id              [];
    int           up_id               [];
    int           cur_start           [$ ];
    int           cur_end             [$ ];
    int           up_start            [$ ];
    int           up_end              [$ ];
    longint       cq1                 [];
    longint       cq2                 [];
    longint       cq3                 [];
    longint       cqd                 [];
    longint       tq1                 [];
    longint       tq2                 [];
    bit           last_row;
    bit           first_row;
    bit           tallies;
    longint       windows = 0;
    usk_runbeat_t header;

    int           run_next = 0;
    int           open_run = -1;
    int           unsent_from = 0;
    bit           head_pending = 1'b0;
    int           open_since = 0;
    int           up_next = 0;
    int           quiet = 0;
    int           last_scan = -1;
    usk_tally_t   pending_tallies     [$ ];

    cur       = new[w + 2];
    up        = new[w + 2];
    cur_id    = new[w + 2];
    up_id     = new[w + 2];
    cq1       = new[w];
    cq2       = new[w];
    cq3       = new[w];
    cqd       = new[w];
    first_row = !flush && y == 0;
    last_row  = !flush && y == f.height - 1;
    tallies   = !flush && y > 0;
    for (int x = 0; x < w; x++) begin
      cur[x+1] = flush ? 1'b0 : f.pixel(x, y);
      up[x+1]  = tallies ? f.pixel(x, y - 1) : 1'b0;
    end

    // Runs of both rows
    for (int x = 0; x < w; x++) begin
      if (cur[x+1] && !cur[x]) cur_start.push_back(x);
      if (cur[x+1] && !cur[x+2]) cur_end.push_back(x);
      if (cur[x+1]) cur_id[x+1] = cur_start.size() - 1;
      if (up[x+1] && !up[x]) up_start.push_back(x);
      if (up[x+1] && !up[x+2]) up_end.push_back(x);
      if (up[x+1]) up_id[x+1] = up_start.size() - 1;
    end
    tq1 = new[up_start.size()];
    tq2 = new[up_start.size()];

    // Windows: current-row ones go to the column of a current pixel, the
    // rest to the upper run as a tally
    for (int c = -1; c < w; c++) begin
      bit a = up[c+1];
      bit b = up[c+2];
      bit d = cur[c+1];
      bit e = cur[c+2];
      int n = a + b + d + e;
      if (d || e) begin
        int col = e ? c + 1 : c;
        if (n == 1) cq1[col]++;
        else if (n == 3) cq3[col]++;
        else if (n == 2 && ((a && e) || (b && d))) cqd[col]++;
        else if (n == 2) cq2[col]++;
        if (n != 4) windows++;
        if (last_row) begin
          if (d && e) cq2[col]++;
          else cq1[col]++;
          windows++;
        end
      end else if (a || b) begin
        int id = b ? up_id[c+2] : up_id[c+1];
        if (a && b) tq2[id]++;
        else tq1[id]++;
        windows++;
      end
    end

    header           = '0;
    header.row       = ROW_W'(flush ? f.height + flush_index : y);
    header.slot      = SLOT_W'(f.slot);
    header.first_row = first_row;
    header.last_row  = last_row;
    header.flush     = flush;

    for (int b = 0; b < beats; b++) begin
      int       lo = 4 * b;
      int       hi = (4 * b + 3 < w) ? 4 * b + 3 : w - 1;
      bit       row_last = (b == beats - 1);
      usk_run_t pieces                                   [$];
      bit       need;
      int       scan;

      // Runs that end in this beat, and the one left open
      while (run_next < cur_start.size() && cur_start[run_next] <= hi) begin
        if (cur_end[run_next] <= hi) begin
          int start = (open_run == run_next) ? unsent_from : cur_start[run_next];
          bit head = (open_run == run_next) ? head_pending : 1'b1;
          pieces.push_back(make_piece(f, y, start, cur_end[run_next], head, 1'b0, cq1, cq2, cq3, cqd
                           ));
          open_run = -1;
          run_next++;
        end else begin
          if (open_run != run_next) begin
            open_run     = run_next;
            unsent_from  = cur_start[run_next];
            head_pending = 1'b1;
            open_since   = b;
          end
          break;
        end
      end

      // Tallies of upper runs whose windows are all seen
      while (tallies && up_next < up_start.size() && (up_end[up_next] + 1 <= hi || row_last)) begin
        usk_tally_t t;
        t       = '0;
        t.valid = 1'b1;
        t.q1    = RUN_QUAD_W'(tq1[up_next]);
        t.q2    = RUN_QUAD_W'(tq2[up_next]);
        pending_tallies.push_back(t);
        up_next++;
      end

      need = pieces.size() > 0 || pending_tallies.size() > 0 || row_last ||
          quiet + 1 >= MARKER_BEATS || $urandom_range(99) < opts.marker_pct;
      if (!need) begin
        quiet++;
        continue;
      end

      scan = hi;
      if (open_run >= 0) begin
        if (!opts.lazy || unsent_from == 0 || b - open_since + 1 >= MARKER_BEATS || $urandom_range(
                99
            ) < opts.piece_pct) begin
          pieces.push_back(make_piece(f, y, unsent_from, hi, head_pending, 1'b1, cq1, cq2, cq3, cqd
                           ));
          head_pending = 1'b0;
          unsent_from  = hi + 1;
          open_since   = b + 1;
        end else begin
          scan = unsent_from - 1;
        end
      end
      if (scan < last_scan) $fatal(1, "run model: scan column falls in row %0d", y);
      last_scan = scan;

      // Two runs and two tallies per transfer
      do begin
        xfer_t x;
        x.data          = header;
        x.data.scan_col = COL_W'(scan);
        x.beat          = b;
        for (int lane = 0; lane < RUN_LANES; lane++) begin
          if (pieces.size() > 0) x.data.run[lane] = pieces.pop_front();
          if (pending_tallies.size() > 0) x.data.tally[lane] = pending_tallies.pop_front();
        end
        x.data.row_end = row_last && pieces.size() == 0 && pending_tallies.size() == 0;
        out.push_back(x);
      end while (pieces.size() > 0 || pending_tallies.size() > 0);
      quiet = 0;
    end
    return windows;
  endfunction

  // Windows of the padded frame holding one to three foreground pixels
  function automatic longint frame_windows(core_frame f);
    longint n = 0;
    for (int wy = -1; wy < f.height; wy++) begin
      for (int wx = -1; wx < f.width; wx++) begin
        int k = f.pixel(
            wx, wy
        ) + f.pixel(
            wx + 1, wy
        ) + f.pixel(
            wx, wy + 1
        ) + f.pixel(
            wx + 1, wy + 1
        );
        if (k >= 1 && k <= 3) n++;
      end
    end
    return n;
  endfunction

endpackage
