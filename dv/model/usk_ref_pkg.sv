// =============================================================================
// usk_ref_pkg.sv : transaction-level reference model of the labeler
// =============================================================================

`ifndef USK_GRAY_STAGE
`define USK_GRAY_STAGE 1
`endif
`ifndef USK_MORPH
`define USK_MORPH 1
`endif
`ifndef USK_GRAY_STATS
`define USK_GRAY_STATS 1
`endif
`ifndef USK_LABEL_IMAGE
`define USK_LABEL_IMAGE 1
`endif
`ifndef USK_RELABEL
`define USK_RELABEL 1
`endif
`ifndef USK_MAX_WIDTH
`define USK_MAX_WIDTH 8192
`endif
`ifndef USK_MAX_HEIGHT
`define USK_MAX_HEIGHT 8192
`endif

package usk_ref_pkg;

  // ===========================================================================
  // Build figures
  // ===========================================================================
  localparam bit GRAY_BUILT = `USK_GRAY_STAGE != 0;
  localparam bit MORPH_BUILT = `USK_MORPH != 0;
  localparam bit STATS_BUILT = `USK_GRAY_STATS != 0;
  localparam bit LIMG_BUILT = `USK_LABEL_IMAGE != 0;
  localparam bit RELABEL_BUILT = LIMG_BUILT && `USK_RELABEL != 0;
  localparam int HIST_BINS = 256;
  localparam int HIST_RECORDS = STATS_BUILT ? HIST_BINS / 16 : 0;
  localparam int STAGES_3X3 = (GRAY_BUILT ? 1 : 0) + (MORPH_BUILT ? 2 : 0);
  localparam int SOURCES = 5;
  localparam int ROIS = 8;
  localparam int BUILD_MAX_WIDTH = `USK_MAX_WIDTH;
  localparam int BUILD_MAX_HEIGHT = `USK_MAX_HEIGHT;

  // Label image: IDs 0 to 65,533, and the code of a pixel without one
  localparam longint LIMG_MAX_IDS = 65534;
  localparam bit [15:0] LIMG_NONE = 16'hFFFF;

  // Final image codes of pixels that name no record
  localparam bit [15:0] FINAL_BACKGROUND = 16'hFFFF;
  localparam bit [15:0] FINAL_DROPPED = 16'hFFFE;

  // Frame-end status bits
  localparam int ST_TRUNCATED = 0;
  localparam int ST_OVERFLOWED = 1;
  localparam int ST_SHORT_LINE = 2;
  localparam int ST_LONG_LINE = 3;
  localparam int ST_EARLY_SOF = 4;
  localparam int ST_TIMEOUT = 5;
  localparam int ST_HISTOGRAM = 6;
  localparam int ST_LABEL_IMAGE = 7;
  localparam int ST_DROPPED = 8;

  // Memories of the injection register, and their codeword widths
  localparam int MEM_TABLE_FIRST = 0;
  localparam int MEM_TABLE_SECOND = 1;
  localparam int MEM_MERGE_LOG = 2;
  localparam int MEM_FEATURES = 3;
  localparam int MEM_FREE_LISTS = 4;
  localparam int MEM_RUN_MARKS = 5;
  localparam int INJECT_MEMORIES = 6;
  localparam int CODEWORD_BITS[INJECT_MEMORIES] = '{46, 46, 60, 72, 15, 18};

  // ===========================================================================
  // Context set as programmed
  // ===========================================================================
  class usk_ref_ctx;
    int unsigned           width                       = 16;
    int unsigned           height                      = 8;
    int unsigned           timeout                     = 0;
    int unsigned           thr_lo                      = 2048;
    int unsigned           thr_hi                      = 4095;
    bit                    invert                      = 0;
    bit              [7:0] roi_enable                  = 0;
    int unsigned           roi_x0       [ROIS];
    int unsigned           roi_x1       [ROIS];
    int unsigned           roi_y0       [ROIS];
    int unsigned           roi_y1       [ROIS];
    int unsigned           thr_src                     = 0;
    int unsigned           lut_src_a                   = 0;
    int unsigned           lut_src_b                   = 0;
    bit                    lut_pair                    = 0;
    bit                    lut_page                    = 0;
    int unsigned           combine                     = 0;
    longint unsigned       area_min                    = 0;
    longint unsigned       area_max                    = 0;
    bit                    border_remove               = 0;
    bit                    label_image                 = 0;
    bit                    relabel                     = 0;
    int unsigned           sobel_shift                 = 0;
    bit              [8:0] morph_mask   [   2];
    int unsigned           morph_mode   [   2];

    // Classifier LUT as last written, shared by every set
    static bit             lut          [   2] [4096];

    function usk_ref_ctx copy();
      usk_ref_ctx c = new();
      c.thr_src    = thr_src;
      c.lut_src_a  = lut_src_a;
      c.lut_src_b  = lut_src_b;
      c.lut_pair   = lut_pair;
      c.lut_page   = lut_page;
      c.combine    = combine;
      c.width      = width;
      c.height     = height;
      c.timeout    = timeout;
      c.thr_lo     = thr_lo;
      c.thr_hi     = thr_hi;
      c.invert     = invert;
      c.roi_enable = roi_enable;
      foreach (roi_x0[r]) begin
        c.roi_x0[r] = roi_x0[r];
        c.roi_x1[r] = roi_x1[r];
        c.roi_y0[r] = roi_y0[r];
        c.roi_y1[r] = roi_y1[r];
      end
      c.area_min      = area_min;
      c.area_max      = area_max;
      c.border_remove = border_remove;
      c.label_image   = label_image;
      c.relabel       = relabel;
      c.sobel_shift   = sobel_shift;
      foreach (morph_mask[k]) begin
        c.morph_mask[k] = morph_mask[k];
        c.morph_mode[k] = morph_mode[k];
      end
      return c;
    endfunction

    // Frame size as taken: 0 counts as 1, and a size above the build's
    // maximum as that maximum
    static function int unsigned taken_size(int unsigned value, int unsigned limit);
      return value == 0 ? 1 : (value > limit ? limit : value);
    endfunction

    function int unsigned frame_width();
      return taken_size(width, BUILD_MAX_WIDTH);
    endfunction

    function int unsigned frame_height();
      return taken_size(height, BUILD_MAX_HEIGHT);
    endfunction

    // Source codes 5 to 7 select the raw gray
    static function int unsigned source_index(int unsigned code);
      return (code >= 1 && code <= 4) ? code : 0;
    endfunction

    function bit is_fg(int x, int y, int unsigned v);
      bit [11:0] sources[SOURCES];
      foreach (sources[k]) sources[k] = v;
      return is_fg_sources(x, y, sources);
    endfunction

    function bit is_fg_sources(int x, int y, bit [11:0] sources[SOURCES]);
      bit        fg;
      bit        in_roi;
      bit        thr;
      bit        lut_bit;
      bit [11:0] value;
      bit [11:0] value_a;
      bit [11:0] value_b;
      bit [11:0] index;
      value   = sources[source_index(thr_src)];
      value_a = sources[source_index(lut_src_a)];
      value_b = sources[source_index(lut_src_b)];
      thr     = (value >= thr_lo) && (value <= thr_hi);
      index   = lut_pair ? {value_a[11:6], value_b[11:6]} : value_a;
      lut_bit = lut[lut_page][index];
      case (combine)
        0:       fg = thr;
        1:       fg = lut_bit;
        2:       fg = thr & lut_bit;
        3:       fg = thr | lut_bit;
        4:       fg = thr ^ lut_bit;
        default: fg = thr;
      endcase
      if (invert) fg = !fg;
      if (roi_enable != 0) begin
        in_roi = 0;
        for (int r = 0; r < ROIS; r++) begin
          if (roi_enable[r] && x >= roi_x0[r] && x <= roi_x1[r] && y >= roi_y0[r] && y <= roi_y1[r])
            in_roi = 1;
        end
        fg = fg && in_roi;
      end
      return fg;
    endfunction
  endclass

  // ===========================================================================
  // Gray stage and morphology
  // ===========================================================================
  function automatic int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // Sources of every pixel, source k of pixel p at k * w * h + p
  function automatic void gray_sources(input bit [11:0] g[], input int w, input int h,
                                       input int unsigned shift, ref bit [11:0] sources[]);
    sources = new[SOURCES * w * h];
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        int n    [3][3];
        int sum;
        int gx;
        int gy;
        int mag;
        int high;
        int low;
        high = 0;
        low  = 4095;
        for (int dy = 0; dy < 3; dy++) begin
          for (int dx = 0; dx < 3; dx++) begin
            n[dy][dx] = g[clamp(y+dy-1, 0, h-1)*w+clamp(x+dx-1, 0, w-1)];
            if (n[dy][dx] > high) high = n[dy][dx];
            if (n[dy][dx] < low) low = n[dy][dx];
          end
        end
        sum = n[0][0] + 2 * n[0][1] + n[0][2] + 2 * n[1][0] + 4 * n[1][1] + 2 * n[1][2] +
            n[2][0] + 2 * n[2][1] + n[2][2];
        gx = (n[0][2] + 2 * n[1][2] + n[2][2]) - (n[0][0] + 2 * n[1][0] + n[2][0]);
        gy = (n[2][0] + 2 * n[2][1] + n[2][2]) - (n[0][0] + 2 * n[0][1] + n[0][2]);
        mag = ((gx < 0 ? -gx : gx) + (gy < 0 ? -gy : gy)) >> shift;
        if (mag > 4095) mag = 4095;
        sources[0*w*h+y*w+x] = 12'(n[1][1]);
        sources[1*w*h+y*w+x] = 12'(sum >> 4);
        sources[2*w*h+y*w+x] = 12'(mag);
        sources[3*w*h+y*w+x] = 12'(high);
        sources[4*w*h+y*w+x] = 12'(low);
      end
    end
  endfunction

  // One 3x3 binary stage over rows 0 to h - 1, background outside
  function automatic void morph_stage(ref bit fg[], input int w, input int h, input bit [8:0] mask,
                                      input int unsigned mode);
    bit result[];
    if (mode != 1 && mode != 2) return;
    result = new[fg.size()];
    foreach (result[p]) result[p] = 0;
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        bit all_set;
        bit any_set;
        all_set = 1;
        any_set = 0;
        for (int k = 0; k < 9; k++) begin
          int nx;
          int ny;
          bit value;
          if (!mask[k]) continue;
          nx    = x + k % 3 - 1;
          ny    = y + k / 3 - 1;
          value = (nx >= 0 && nx < w && ny >= 0 && ny < h) ? fg[ny*w+nx] : 0;
          all_set &= value;
          any_set |= value;
        end
        result[y*w+x] = mode == 1 ? all_set : any_set;
      end
    end
    foreach (result[p]) fg[p] = result[p];
  endfunction

  // ===========================================================================
  // Records
  // ===========================================================================
  typedef struct {
    bit [7:0]        flags;
    longint unsigned area;
    longint unsigned x_min;
    longint unsigned x_max;
    longint unsigned y_min;
    longint unsigned y_max;
    longint unsigned gray_min;
    longint unsigned gray_max;
    longint unsigned gray_sum;
    longint unsigned sum_x;
    longint unsigned sum_y;
    longint unsigned sum_x2;
    longint unsigned sum_y2;
    longint unsigned sum_xy;
    longint unsigned span_xpy;
    longint unsigned span_xmy;
    longint unsigned quad_corner;
    longint unsigned quad_edge;
    longint unsigned quad_diag;
    longint          euler;
  } usk_ref_comp_t;

  typedef struct {
    bit [7:0]        flags;
    bit [7:0]        reserved_flags;
    longint unsigned records;
    int unsigned     camera;
    int unsigned     set;
    int unsigned     seq;
    bit [15:0]       status;
    int unsigned     width;
    int unsigned     height;
    int unsigned     last_row;
    longint unsigned components;
    longint unsigned filtered;
    longint unsigned fg_pixels;
    longint unsigned unlabeled;
    int unsigned     ecc_corrected;
    int unsigned     ecc_uncorrected;
    int unsigned     ids;
    bit              reserved_zero;
  } usk_ref_end_t;

  function automatic bit [511:0] pack_comp(usk_ref_comp_t r);
    bit [511:0] d;
    d          = '0;
    d[7:0]     = r.flags;
    d[34:8]    = r.area[26:0];
    d[47:35]   = r.x_min[12:0];
    d[60:48]   = r.x_max[12:0];
    d[73:61]   = r.y_min[12:0];
    d[86:74]   = r.y_max[12:0];
    d[98:87]   = r.gray_min[11:0];
    d[110:99]  = r.gray_max[11:0];
    d[148:111] = r.gray_sum[37:0];
    d[186:149] = r.sum_x[37:0];
    d[224:187] = r.sum_y[37:0];
    d[275:225] = r.sum_x2[50:0];
    d[326:276] = r.sum_y2[50:0];
    d[376:327] = r.sum_xy[49:0];
    d[390:377] = r.span_xpy[13:0];
    d[404:391] = r.span_xmy[13:0];
    d[431:405] = r.quad_corner[26:0];
    d[458:432] = r.quad_edge[26:0];
    d[485:459] = r.quad_diag[26:0];
    d[511:486] = r.euler[25:0];
    return d;
  endfunction

  function automatic usk_ref_comp_t unpack_comp(bit [511:0] d);
    usk_ref_comp_t r;
    r.flags       = d[7:0];
    r.area        = d[34:8];
    r.x_min       = d[47:35];
    r.x_max       = d[60:48];
    r.y_min       = d[73:61];
    r.y_max       = d[86:74];
    r.gray_min    = d[98:87];
    r.gray_max    = d[110:99];
    r.gray_sum    = d[148:111];
    r.sum_x       = d[186:149];
    r.sum_y       = d[224:187];
    r.sum_x2      = d[275:225];
    r.sum_y2      = d[326:276];
    r.sum_xy      = d[376:327];
    r.span_xpy    = d[390:377];
    r.span_xmy    = d[404:391];
    r.quad_corner = d[431:405];
    r.quad_edge   = d[458:432];
    r.quad_diag   = d[485:459];
    r.euler       = longint'(signed'(d[511:486]));
    return r;
  endfunction

  function automatic usk_ref_end_t unpack_end(bit [511:0] d);
    usk_ref_end_t e;
    e.flags           = d[7:0];
    e.reserved_flags  = d[15:8];
    e.records         = d[39:16];
    e.camera          = d[47:40];
    e.set             = d[55:48];
    e.seq             = d[71:56];
    e.status          = d[87:72];
    e.width           = d[101:88];
    e.height          = d[115:102];
    e.last_row        = d[128:116];
    e.components      = d[155:129];
    e.filtered        = d[182:156];
    e.fg_pixels       = d[209:183];
    e.unlabeled       = d[236:210];
    e.ecc_corrected   = d[252:237];
    e.ecc_uncorrected = d[268:253];
    e.ids             = d[285:269];
    e.reserved_zero   = (d[511:286] == '0);
    return e;
  endfunction

  function automatic string comp_str(usk_ref_comp_t r);
    return $sformatf(
        "flags=%02h area=%0d x=%0d..%0d y=%0d..%0d gray=%0d..%0d gsum=%0d sx=%0d sy=%0d sx2=%0d sy2=%0d sxy=%0d spans=%0d/%0d quads=%0d/%0d/%0d euler=%0d",
        r.flags,
        r.area,
        r.x_min,
        r.x_max,
        r.y_min,
        r.y_max,
        r.gray_min,
        r.gray_max,
        r.gray_sum,
        r.sum_x,
        r.sum_y,
        r.sum_x2,
        r.sum_y2,
        r.sum_xy,
        r.span_xpy,
        r.span_xmy,
        r.quad_corner,
        r.quad_edge,
        r.quad_diag,
        r.euler
    );
  endfunction

  function automatic string end_str(usk_ref_end_t e);
    return $sformatf(
        "flags=%02h records=%0d cam=%0d set=%0d seq=%0d status=%04h W=%0d H=%0d last_row=%0d comps=%0d filtered=%0d fg=%0d unlabeled=%0d ecc=%0d/%0d ids=%0d",
        e.flags,
        e.records,
        e.camera,
        e.set,
        e.seq,
        e.status,
        e.width,
        e.height,
        e.last_row,
        e.components,
        e.filtered,
        e.fg_pixels,
        e.unlabeled,
        e.ecc_corrected,
        e.ecc_uncorrected,
        e.ids
    );
  endfunction

  // Field-by-field differences, empty when equal; gray fields are optional
  function automatic string comp_diff(usk_ref_comp_t seen, usk_ref_comp_t want, bit check_gray);
    string s = "";
    if (seen.flags != want.flags) s = {s, $sformatf(" flags %02h/%02h", seen.flags, want.flags)};
    if (seen.area != want.area) s = {s, $sformatf(" area %0d/%0d", seen.area, want.area)};
    if (seen.x_min != want.x_min) s = {s, $sformatf(" x_min %0d/%0d", seen.x_min, want.x_min)};
    if (seen.x_max != want.x_max) s = {s, $sformatf(" x_max %0d/%0d", seen.x_max, want.x_max)};
    if (seen.y_min != want.y_min) s = {s, $sformatf(" y_min %0d/%0d", seen.y_min, want.y_min)};
    if (seen.y_max != want.y_max) s = {s, $sformatf(" y_max %0d/%0d", seen.y_max, want.y_max)};
    if (check_gray) begin
      if (seen.gray_min != want.gray_min)
        s = {s, $sformatf(" gray_min %0d/%0d", seen.gray_min, want.gray_min)};
      if (seen.gray_max != want.gray_max)
        s = {s, $sformatf(" gray_max %0d/%0d", seen.gray_max, want.gray_max)};
      if (seen.gray_sum != want.gray_sum)
        s = {s, $sformatf(" gray_sum %0d/%0d", seen.gray_sum, want.gray_sum)};
    end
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

  // The ids field is not compared here, because the label-image check bounds it
  function automatic string end_diff(usk_ref_end_t seen, usk_ref_end_t want);
    string s = "";
    if (seen.flags != want.flags) s = {s, $sformatf(" flags %02h/%02h", seen.flags, want.flags)};
    if (seen.reserved_flags != 0) s = {s, $sformatf(" reserved %02h", seen.reserved_flags)};
    if (seen.records != want.records)
      s = {s, $sformatf(" records %0d/%0d", seen.records, want.records)};
    if (seen.camera != want.camera) s = {s, $sformatf(" camera %0d/%0d", seen.camera, want.camera)};
    if (seen.set != want.set) s = {s, $sformatf(" set %0d/%0d", seen.set, want.set)};
    if (seen.seq != want.seq) s = {s, $sformatf(" seq %0d/%0d", seen.seq, want.seq)};
    if (seen.status != want.status)
      s = {s, $sformatf(" status %04h/%04h", seen.status, want.status)};
    if (seen.width != want.width) s = {s, $sformatf(" width %0d/%0d", seen.width, want.width)};
    if (seen.height != want.height) s = {s, $sformatf(" height %0d/%0d", seen.height, want.height)};
    if (seen.last_row != want.last_row)
      s = {s, $sformatf(" last_row %0d/%0d", seen.last_row, want.last_row)};
    if (seen.components != want.components)
      s = {s, $sformatf(" components %0d/%0d", seen.components, want.components)};
    if (seen.filtered != want.filtered)
      s = {s, $sformatf(" filtered %0d/%0d", seen.filtered, want.filtered)};
    if (seen.fg_pixels != want.fg_pixels)
      s = {s, $sformatf(" fg_pixels %0d/%0d", seen.fg_pixels, want.fg_pixels)};
    if (seen.unlabeled != want.unlabeled)
      s = {s, $sformatf(" unlabeled %0d/%0d", seen.unlabeled, want.unlabeled)};
    if (seen.ecc_corrected != want.ecc_corrected)
      s = {s, $sformatf(" ecc_corrected %0d/%0d", seen.ecc_corrected, want.ecc_corrected)};
    if (seen.ecc_uncorrected != want.ecc_uncorrected)
      s = {s, $sformatf(" ecc_uncorrected %0d/%0d", seen.ecc_uncorrected, want.ecc_uncorrected)};
    if (!seen.reserved_zero) s = {s, " reserved bits set"};
    return s;
  endfunction

  // ===========================================================================
  // One frame in, its records out
  // ===========================================================================
  class usk_ref_frame;
    // Inputs
    usk_ref_ctx             ctx;
    int unsigned            camera;
    int unsigned            set;
    int unsigned            seq;
    bit              [11:0] gray           [];
    bit                     cut;
    int unsigned            cut_row;
    int unsigned            cut_col;
    bit              [15:0] status_in;

    // Outputs
    usk_ref_comp_t          all_comps      [$        ];
    usk_ref_comp_t          kept           [$        ];
    longint unsigned        last_pixel     [$        ];
    longint unsigned        kept_last_pixel[$        ];
    int unsigned            hist           [HIST_BINS];
    usk_ref_end_t           frame_end;

    // Labeler input and component of every pixel, -1 for background
    bit                     fg_map         [];
    int                     comp_map       [];
    // Index in kept of every component, -1 when the filter drops it
    int                     kept_index     [$        ];
    // Bounds of the IDs a label image needs: runs that touch no run of the
    // row above, and runs whose first pixel touches none
    longint                 min_ids;
    longint                 max_ids;
    // IDs are given in raster order of runs, so an ID held on row y is below
    // ids_through[y], and an ID of component i is at least id_floor[i]
    longint                 ids_through    [];
    longint                 id_floor       [$        ];
    // Kept records that a double-bit memory error may poison, and how many
    // of them at most
    bit                     poison_may     [$        ];
    int unsigned            poison_limit;

    function new(usk_ref_ctx ctx, int unsigned camera, int unsigned set, int unsigned seq);
      this.ctx     = ctx.copy();
      this.camera  = camera;
      this.set     = set;
      this.seq     = seq;
      gray         = new[ctx.frame_width() * ctx.frame_height()];
      cut          = 0;
      cut_row      = 0;
      cut_col      = 0;
      status_in    = 0;
      poison_limit = 0;
    endfunction

    function void set_cut(int unsigned row, int unsigned col);
      cut     = 1;
      cut_row = row;
      cut_col = col;
    endfunction

    // A pixel at or past the cut was never received, so it counts as background
    function bit present(int x, int y);
      if (!cut) return 1;
      if (y < int'(cut_row)) return 1;
      if (y == int'(cut_row) && x < int'(cut_col)) return 1;
      return 0;
    endfunction

    function void compute();
      int                     w;
      int                     h;
      bit                     fg       [];
      int                     lab      [];
      int                     n;
      int                     queue    [$ ];
      longint                 xpy_min  [];
      longint                 xpy_max  [];
      longint                 xmy_min  [];
      longint                 xmy_max  [];
      longint                 q1       [];
      longint                 q2       [];
      longint                 q3       [];
      longint                 qd       [];
      longint                 row_end_x[];
      usk_ref_comp_t          c;
      longint unsigned        fg_total;
      longint unsigned        filtered;
      int                     last_row;
      int                     rows;
      bit              [11:0] pixels   [];
      bit              [11:0] sources  [];

      w        = ctx.frame_width();
      h        = ctx.frame_height();
      fg       = new[w * h];
      lab      = new[w * h];
      fg_total = 0;

      // One background row follows a cut inside a line, except on the last row
      if (!cut) last_row = h - 1;
      else if (cut_col > 0 && cut_row < h - 1) last_row = cut_row + 1;
      else last_row = cut_row;
      rows   = last_row + 1;

      // Pipeline input over the processed rows, padded pixels gray 0
      pixels = new[w * rows];
      for (int y = 0; y < rows; y++)
      for (int x = 0; x < w; x++) pixels[y*w+x] = present(x, y) ? gray[y*w+x] : 12'd0;
      if (GRAY_BUILT) gray_sources(pixels, w, rows, ctx.sobel_shift, sources);

      // Classifier, padded pixels background
      foreach (fg[p]) begin
        fg[p]  = 0;
        lab[p] = -1;
      end
      for (int y = 0; y < rows; y++) begin
        for (int x = 0; x < w; x++) begin
          bit [11:0] pixel_sources[SOURCES];
          if (!present(x, y)) continue;
          for (int k = 0; k < SOURCES; k++)
          pixel_sources[k] = GRAY_BUILT ? sources[k*w*rows+y*w+x] : pixels[y*w+x];
          fg[y*w+x] = ctx.is_fg_sources(x, y, pixel_sources);
        end
      end

      // Two binary stages, stage 0 first, padded pixels background in each
      if (MORPH_BUILT) begin
        for (int stage = 0; stage < 2; stage++) begin
          morph_stage(fg, w, rows, ctx.morph_mask[stage], ctx.morph_mode[stage]);
          for (int y = 0; y < rows; y++)
          for (int x = 0; x < w; x++) if (!present(x, y)) fg[y*w+x] = 0;
        end
      end
      foreach (fg[p]) if (fg[p]) fg_total++;

      // Histogram of the raw gray of received pixels only
      foreach (hist[b]) hist[b] = 0;
      for (int y = 0; y < h; y++)
      for (int x = 0; x < w; x++) if (present(x, y)) hist[gray[y*w+x][11:4]]++;

      // Flood fill in raster order of first pixel
      n = 0;
      for (int p = 0; p < w * h; p++) begin
        if (fg[p] && lab[p] < 0) begin
          lab[p] = n;
          queue.push_back(p);
          while (queue.size() > 0) begin
            int q;
            int qx;
            int qy;
            q  = queue.pop_front();
            qx = q % w;
            qy = q / w;
            for (int dy = -1; dy <= 1; dy++) begin
              for (int dx = -1; dx <= 1; dx++) begin
                int nx;
                int ny;
                nx = qx + dx;
                ny = qy + dy;
                if (nx >= 0 && nx < w && ny >= 0 && ny < h) begin
                  if (fg[ny*w+nx] && lab[ny*w+nx] < 0) begin
                    lab[ny*w+nx] = n;
                    queue.push_back(ny * w + nx);
                  end
                end
              end
            end
          end
          n++;
        end
      end

      // Per-component sums
      all_comps.delete();
      last_pixel.delete();
      xpy_min   = new[n];
      xpy_max   = new[n];
      xmy_min   = new[n];
      xmy_max   = new[n];
      q1        = new[n];
      q2        = new[n];
      q3        = new[n];
      qd        = new[n];
      row_end_x = new[n];
      for (int i = 0; i < n; i++) begin
        c          = '{default: 0};
        c.x_min    = w;
        c.y_min    = h;
        c.gray_min = STATS_BUILT ? 4095 : 0;
        all_comps.push_back(c);
        last_pixel.push_back(0);
        xpy_min[i]   = 1 << 30;
        xpy_max[i]   = -(1 << 30);
        xmy_min[i]   = 1 << 30;
        xmy_max[i]   = -(1 << 30);
        q1[i]        = 0;
        q2[i]        = 0;
        q3[i]        = 0;
        qd[i]        = 0;
        row_end_x[i] = -1;
      end
      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          int              i;
          longint unsigned v;
          if (!fg[y*w+x]) continue;
          i = lab[y*w+x];
          v = pixels[y*w+x];
          all_comps[i].area++;
          if (x < all_comps[i].x_min) all_comps[i].x_min = x;
          if (x > all_comps[i].x_max) all_comps[i].x_max = x;
          if (y < all_comps[i].y_min) all_comps[i].y_min = y;
          if (y > all_comps[i].y_max) begin
            all_comps[i].y_max = y;
            row_end_x[i]       = -1;
          end
          if (y == all_comps[i].y_max && x > row_end_x[i]) row_end_x[i] = x;
          // Without GRAY_STATS the gray fields read 0
          if (STATS_BUILT) begin
            if (v < all_comps[i].gray_min) all_comps[i].gray_min = v;
            if (v > all_comps[i].gray_max) all_comps[i].gray_max = v;
            all_comps[i].gray_sum += v;
          end
          all_comps[i].sum_x += x;
          all_comps[i].sum_y += y;
          all_comps[i].sum_x2 += longint'(x) * x;
          all_comps[i].sum_y2 += longint'(y) * y;
          all_comps[i].sum_xy += longint'(x) * y;
          if (x + y < xpy_min[i]) xpy_min[i] = x + y;
          if (x + y > xpy_max[i]) xpy_max[i] = x + y;
          if (x - y < xmy_min[i]) xmy_min[i] = x - y;
          if (x - y > xmy_max[i]) xmy_max[i] = x - y;
          last_pixel[i] = longint'(y) * w + x;
        end
      end

      // Bit-quad windows over the frame padded by one pixel on every side
      for (int y = -1; y < h; y++) begin
        for (int x = -1; x < w; x++) begin
          bit p     [4];
          int cnt;
          int owner;
          owner = -1;
          cnt   = 0;
          for (int k = 0; k < 4; k++) begin
            int px;
            int py;
            px   = x + (k % 2);
            py   = y + (k / 2);
            p[k] = (px >= 0 && px < w && py >= 0 && py < h) ? fg[py*w+px] : 0;
            if (p[k]) begin
              cnt++;
              owner = lab[py*w+px];
            end
          end
          if (cnt == 1) q1[owner]++;
          else if (cnt == 3) q3[owner]++;
          else if (cnt == 2) begin
            // Diagonal pairs are top-left with bottom-right or top-right with bottom-left
            if ((p[0] && p[3]) || (p[1] && p[2])) qd[owner]++;
            else q2[owner]++;
          end
        end
      end

      // Flags, spans, quads and the filter
      kept.delete();
      kept_last_pixel.delete();
      kept_index.delete();
      filtered = 0;
      for (int i = 0; i < n; i++) begin
        bit     border;
        bit     incomplete;
        bit     drop;
        longint e4;
        all_comps[i].span_xpy    = xpy_max[i] - xpy_min[i];
        all_comps[i].span_xmy    = xmy_max[i] - xmy_min[i];
        all_comps[i].quad_corner = q1[i] + q3[i];
        all_comps[i].quad_edge   = q2[i];
        all_comps[i].quad_diag   = qd[i];
        e4                       = q1[i] - q3[i] - 2 * qd[i];
        if (e4 % 4 != 0) $error("usk_ref_frame: bit-quad sum %0d not a multiple of 4", e4);
        all_comps[i].euler = e4 / 4;
        border = all_comps[i].x_min == 0 || all_comps[i].x_max == w - 1 ||
            all_comps[i].y_min == 0 || all_comps[i].y_max == h - 1;
        incomplete = 0;
        if (cut) begin
          longint r;
          longint cc;
          r  = longint'(cut_row) - STAGES_3X3;
          cc = longint'(cut_col) - STAGES_3X3;
          if (longint'(all_comps[i].y_max) >= r) incomplete = 1;
          if (longint'(all_comps[i].y_max) == r - 1 && row_end_x[i] >= cc - 1) incomplete = 1;
        end
        all_comps[i].flags = {4'b0, incomplete, border, 2'd0};
        drop = all_comps[i].area < ctx.area_min ||
            (ctx.area_max != 0 && all_comps[i].area > ctx.area_max) ||
            (ctx.border_remove && border);
        if (drop) begin
          filtered++;
          kept_index.push_back(-1);
        end else begin
          kept_index.push_back(kept.size());
          kept.push_back(all_comps[i]);
          kept_last_pixel.push_back(last_pixel[i]);
        end
      end

      // Runs and their contact with the row above
      min_ids     = 0;
      max_ids     = 0;
      ids_through = new[h];
      id_floor.delete();
      for (int i = 0; i < n; i++) id_floor.push_back(-1);
      for (int y = 0; y < h; y++) begin
        int x;
        x = 0;
        while (x < w) begin
          int start;
          bit touch;
          bit first_touch;
          if (!fg[y*w+x]) begin
            x++;
            continue;
          end
          start = x;
          while (x < w && fg[y*w+x]) x++;
          touch       = 0;
          first_touch = 0;
          if (y > 0) begin
            for (int ux = start - 1; ux <= x; ux++)
            if (ux >= 0 && ux < w && fg[(y-1)*w+ux]) touch = 1;
            for (int ux = start - 1; ux <= start + 1; ux++)
            if (ux >= 0 && ux < w && fg[(y-1)*w+ux]) first_touch = 1;
          end
          if (id_floor[lab[y*w+start]] < 0) id_floor[lab[y*w+start]] = min_ids;
          if (!touch) min_ids++;
          if (!first_touch) max_ids++;
        end
        ids_through[y] = max_ids;
      end
      fg_map                           = fg;
      comp_map                         = lab;

      frame_end                        = '{default: 0};
      frame_end.flags                  = 8'd1;
      frame_end.records                = kept.size();
      frame_end.camera                 = camera;
      frame_end.set                    = set;
      frame_end.seq                    = seq & 16'hffff;
      frame_end.status                 = status_in | (cut ? 16'h1 : 16'h0);
      frame_end.status[ST_HISTOGRAM]   = STATS_BUILT;
      frame_end.width                  = w;
      frame_end.height                 = h;
      frame_end.last_row               = last_row;
      frame_end.components             = n;
      frame_end.filtered               = filtered;
      frame_end.fg_pixels              = fg_total;
      frame_end.reserved_zero          = 1;

      // Every foreground pixel gets an ID unless the frame needs too many
      frame_end.status[ST_LABEL_IMAGE] = LIMG_BUILT && ctx.label_image && min_ids <= LIMG_MAX_IDS;

      poison_may.delete();
      foreach (kept[i]) poison_may.push_back(0);
      poison_limit = 0;
    endfunction

    // Final image of a relabel job. Each provisional ID is mapped to the ring
    // index of its component's record, matched by content among the records
    // as published, and pixels of background and of dropped components get
    // their own codes. A pixel whose ID its component does not own, or a
    // kept component whose record is not found, is counted in the result.
    function int final_image(input usk_ref_comp_t recs[$], input bit [15:0] provisional[],
                             input bit check_gray, output bit [15:0] final_pixels[]);
      int         w;
      int         rows;
      int         faults;
      int         record_of[int];
      int         id_comp  [int];
      int         used     [int];
      bit [511:0] key;
      w            = ctx.frame_width();
      rows         = frame_end.last_row + 1;
      faults       = 0;
      final_pixels = new[w * rows];

      // Record of every kept component, the first unused one of equal content
      foreach (kept_index[i]) begin
        record_of[i] = -1;
        if (kept_index[i] < 0) continue;
        key = pack_comp(kept[kept_index[i]]);
        if (!check_gray) key[148:87] = '0;
        foreach (recs[r]) begin
          bit [511:0] seen;
          seen = pack_comp(recs[r]);
          if (!check_gray) seen[148:87] = '0;
          if (seen == key && !used.exists(r)) begin
            record_of[i] = r;
            used[r]      = 1;
            break;
          end
        end
        if (record_of[i] < 0) faults++;
      end

      for (int p = 0; p < w * rows; p++) begin
        int i;
        if (!fg_map[p]) begin
          final_pixels[p] = FINAL_BACKGROUND;
          continue;
        end
        i = comp_map[p];
        if (id_comp.exists(provisional[p]) && id_comp[provisional[p]] != i) faults++;
        id_comp[provisional[p]] = i;
        if (kept_index[i] < 0) final_pixels[p] = FINAL_DROPPED;
        else if (record_of[i] < 0) final_pixels[p] = FINAL_DROPPED;
        else final_pixels[p] = 16'(record_of[i]);
      end
      return faults;
    endfunction

    // An injection that may take effect while this frame is processed. The
    // table and merge log keep every entry twice and the free lists only lose
    // the label read, so those leave every record exact. A double-bit error
    // in the feature store poisons the record whose word was read, and one in
    // the rightmost-run table the record of the root whose mark was read,
    // which still completes exactly once. Either read can fall on any
    // component of the frame, so each record may be the one.
    function void allow_injection(int unsigned memory, bit double_bit);
      foreach (poison_may[i]) poison_may[i] = 0;
      poison_limit = 0;
      if (!double_bit || (memory != MEM_FEATURES && memory != MEM_RUN_MARKS)) return;
      foreach (poison_may[i]) poison_may[i] = 1;
      poison_limit = 1;
    endfunction

    // Frame-end record of the frame once one of its component records is
    // poisoned. Its IDs are not trusted, so the label image is not valid.
    function usk_ref_end_t poisoned_end();
      usk_ref_end_t e;
      e                        = frame_end;
      e.status[ST_LABEL_IMAGE] = 0;
      return e;
    endfunction

    // Remap entries written for ids IDs, in whole 64-byte blocks. In a
    // poisoned frame every one of them holds 0xFFFF.
    static function longint unsigned remap_entries(longint unsigned ids);
      return (ids + 31) / 32 * 32;
    endfunction

  endclass

  // Bins 16 k to 16 k + 15 of histogram record k, 32 bits each
  function automatic int unsigned hist_bin(bit [511:0] d, int j);
    return d[32*j+:32];
  endfunction

endpackage
