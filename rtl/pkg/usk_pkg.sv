// =============================================================================
// usk_pkg.sv : build options, tags, stream types and record layouts
// =============================================================================

`ifndef USK_MAX_WIDTH
`define USK_MAX_WIDTH 8192
`endif
`ifndef USK_MAX_HEIGHT
`define USK_MAX_HEIGHT 8192
`endif
`ifndef USK_LABELS
`define USK_LABELS 8192
`endif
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

package usk_pkg;

  // ===========================================================================
  // Build options
  // ===========================================================================
  localparam int unsigned MAX_WIDTH = `USK_MAX_WIDTH;
  localparam int unsigned MAX_HEIGHT = `USK_MAX_HEIGHT;
  localparam int unsigned LABELS = `USK_LABELS;
  localparam bit GRAY_STAGE = `USK_GRAY_STAGE;
  localparam bit MORPH = `USK_MORPH;
  localparam bit GRAY_STATS = `USK_GRAY_STATS;
  localparam bit LABEL_IMAGE = `USK_LABEL_IMAGE;
  // The relabel engine reads the label image, so it is built only with it
  localparam bit RELABEL = `USK_RELABEL && `USK_LABEL_IMAGE;

  // One 3x3 stage in the gray stage, two in the morphology
  localparam int unsigned NUM_3X3 = (GRAY_STAGE ? 1 : 0) + (MORPH ? 2 : 0);
  // Rows injected after every frame: one per 3x3 stage plus the closing sweep
  localparam int unsigned FLUSH_ROWS = NUM_3X3 + 1;

  // ===========================================================================
  // Named widths
  // ===========================================================================
  localparam int unsigned CAMERAS = 4;
  localparam int unsigned CAM_W = 2;
  localparam int unsigned SETS = 8;
  localparam int unsigned SET_W = 3;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned SEQ_W = 16;

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned PIX_W = 12;
  localparam int unsigned AXIS_W = LANES * PIX_W;

  localparam int unsigned COL_W = $clog2(MAX_WIDTH);
  localparam int unsigned ROW_W = $clog2(MAX_HEIGHT);
  localparam int unsigned DIM_W = COL_W + 1;
  localparam int unsigned HEIGHT_W = ROW_W + 1;
  localparam int unsigned BEAT_W = COL_W - LANE_W;
  localparam int unsigned LINE_BEATS = MAX_WIDTH / LANES;

  localparam int unsigned LABEL_W = $clog2(LABELS);
  localparam int unsigned RANK_W = ROW_W + COL_W;
  localparam int unsigned TIMEOUT_W = 24;

  // Label 0 is never allocated and means "no label"
  localparam logic [LABEL_W-1:0] NO_LABEL = '0;

  // ===========================================================================
  // Frame tag
  // ===========================================================================
  typedef struct packed {
    logic [CAM_W-1:0]  cam;
    logic [SET_W-1:0]  set;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
  } usk_tag_t;

  // ===========================================================================
  // Context parameter set
  // ===========================================================================
  localparam int unsigned ROIS = 8;
  localparam int unsigned SRC_W = 3;
  localparam int unsigned SOURCES = 5;
  localparam int unsigned AREA_W = 27;

  // Gray sources seen by the classifier
  typedef enum logic [SRC_W-1:0] {
    SRC_RAW    = 3'd0,
    SRC_SMOOTH = 3'd1,
    SRC_SOBEL  = 3'd2,
    SRC_MAX    = 3'd3,
    SRC_MIN    = 3'd4
  } usk_src_e;

  typedef enum logic [2:0] {
    COMB_THRESH = 3'd0,
    COMB_LUT    = 3'd1,
    COMB_AND    = 3'd2,
    COMB_OR     = 3'd3,
    COMB_XOR    = 3'd4
  } usk_comb_e;

  typedef enum logic [1:0] {
    MORPH_PASS   = 2'd0,
    MORPH_ERODE  = 2'd1,
    MORPH_DILATE = 2'd2
  } usk_morph_e;

  typedef struct packed {
    logic [COL_W-1:0] x0;
    logic [COL_W-1:0] x1;
    logic [ROW_W-1:0] y0;
    logic [ROW_W-1:0] y1;
  } usk_roi_t;

  typedef struct packed {
    usk_morph_e mode;
    logic [8:0] mask;
  } usk_morph_cfg_t;

  typedef struct packed {
    logic [DIM_W-1:0]     width;
    logic [HEIGHT_W-1:0]  height;
    logic [TIMEOUT_W-1:0] timeout;
    logic [1:0]           sobel_shift;
    usk_src_e             thr_src;
    logic [PIX_W-1:0]     thr_lo;
    logic [PIX_W-1:0]     thr_hi;
    logic                 lut_pair;
    usk_src_e             lut_src_a;
    usk_src_e             lut_src_b;
    logic                 lut_page;
    usk_comb_e            combine;
    logic                 invert;
    logic [ROIS-1:0]      roi_enable;
    usk_roi_t [ROIS-1:0]  roi;
    usk_morph_cfg_t [1:0] morph;
    logic [AREA_W-1:0]    area_min;
    logic [AREA_W-1:0]    area_max;
    logic                 border_remove;
    logic                 label_image;
    logic                 relabel;
  } usk_ctx_t;

  // ===========================================================================
  // Pixel streams
  // ===========================================================================
  typedef logic [LANES-1:0][PIX_W-1:0] usk_pix4_t;

  // One beat of four pixels. Row flags repeat on every beat of the row.
  typedef struct packed {
    usk_pix4_t         gray;
    logic [LANES-1:0]  fg;
    logic [LANES-1:0]  in_frame;
    logic [BEAT_W-1:0] beat;
    logic [ROW_W-1:0]  row;
    logic [SLOT_W-1:0] slot;
    logic              first_beat;
    logic              last_beat;
    logic              first_row;
    logic              last_row;
    logic              flush;
    logic              trunc;
  } usk_beat_t;

  // Beat with the gray stage's derived sources (smooth, Sobel, max, min)
  typedef struct packed {
    usk_beat_t                                base;
    logic [SOURCES-2:0][LANES-1:0][PIX_W-1:0] derived;
  } usk_gray_beat_t;

  // ===========================================================================
  // Run stream from the run encoder to the labeler
  // ===========================================================================
  localparam int unsigned RUN_LANES = 2;
  localparam int unsigned RUN_AREA_W = DIM_W;
  localparam int unsigned RUN_SUMX_W = 2 * COL_W + 1;
  localparam int unsigned RUN_SUMX2_W = 3 * COL_W;
  localparam int unsigned RUN_GSUM_W = PIX_W + DIM_W;
  localparam int unsigned RUN_QUAD_W = DIM_W + 1;
  localparam int unsigned MARKER_BEATS = 16;
  localparam int unsigned RUN_FIFO_DEPTH = 512;

  // A whole run, or a piece of a run that is still open at the scan column.
  // Features cover only the pixels of this piece.
  typedef struct packed {
    logic                   valid;
    logic                   head;
    logic                   open;
    logic [COL_W-1:0]       x_start;
    logic [COL_W-1:0]       x_end;
    logic [RUN_SUMX_W-1:0]  sum_x;
    logic [RUN_SUMX2_W-1:0] sum_x2;
    logic [RUN_GSUM_W-1:0]  gray_sum;
    logic [PIX_W-1:0]       gray_min;
    logic [PIX_W-1:0]       gray_max;
    logic [RUN_QUAD_W-1:0]  q1;
    logic [RUN_QUAD_W-1:0]  q2;
    logic [RUN_QUAD_W-1:0]  q3;
    logic [RUN_QUAD_W-1:0]  qd;
  } usk_run_t;

  // Windows below one upper run whose foreground lies only in the upper row
  typedef struct packed {
    logic                  valid;
    logic [RUN_QUAD_W-1:0] q1;
    logic [RUN_QUAD_W-1:0] q2;
  } usk_tally_t;

  // One run-stream transfer. run[0] lies left of run[1], and tallies follow
  // the order of the upper row's runs. A tally never goes out before the
  // transfer whose scan_col reaches the column before the beat that holds
  // its upper run's last pixel.
  typedef struct packed {
    usk_run_t [RUN_LANES-1:0]   run;
    usk_tally_t [RUN_LANES-1:0] tally;
    logic [COL_W-1:0]           scan_col;
    logic [ROW_W-1:0]           row;
    logic [SLOT_W-1:0]          slot;
    logic                       first_row;
    logic                       last_row;
    logic                       row_end;
    logic                       flush;
  } usk_runbeat_t;

  // ===========================================================================
  // Feature operations from the labeler
  // ===========================================================================
  localparam int unsigned FEAT_ADD_LANES = 4;
  localparam int unsigned FEAT_MERGE_LANES = 2;
  localparam int unsigned FEAT_CLOSE_LANES = 2;

  // Whole run, or an upper run's bit-quad tally with zero area
  typedef struct packed {
    logic [LABEL_W-1:0]     label;
    logic                   fresh;
    logic                   poison;
    logic [SLOT_W-1:0]      slot;
    logic [ROW_W-1:0]       row;
    logic [COL_W-1:0]       x_start;
    logic [COL_W-1:0]       x_end;
    logic [RUN_AREA_W-1:0]  area;
    logic [RUN_SUMX_W-1:0]  sum_x;
    logic [RUN_SUMX2_W-1:0] sum_x2;
    logic [RUN_GSUM_W-1:0]  gray_sum;
    logic [PIX_W-1:0]       gray_min;
    logic [PIX_W-1:0]       gray_max;
    logic [RUN_QUAD_W-1:0]  q1;
    logic [RUN_QUAD_W-1:0]  q2;
    logic [RUN_QUAD_W-1:0]  q3;
    logic [RUN_QUAD_W-1:0]  qd;
  } usk_run_feat_t;

  typedef struct packed {
    logic [LABEL_W-1:0] winner;
    logic [LABEL_W-1:0] loser;
    logic               poison;
  } usk_merge_t;

  // A close may carry the bit-quad tally of the upper run that closed its
  // label, which the store adds as it reads the record out
  typedef struct packed {
    logic [LABEL_W-1:0]    label;
    logic [SLOT_W-1:0]     slot;
    logic [RUN_QUAD_W-1:0] q1;
    logic [RUN_QUAD_W-1:0] q2;
  } usk_close_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              truncated;
    logic              overflowed;
    logic [ROW_W-1:0]  last_row;
    logic [AREA_W-1:0] unlabeled;
  } usk_frame_end_t;

  // How far the sweep has gone on a row of a label-image frame. Every piece
  // of the row that ends at or before col has been sent, and a row end
  // covers the whole row.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic              row_end;
  } usk_progress_t;

  // Applied in this order: adds, merges (lane 0 first), closes, progress,
  // frame end
  typedef struct packed {
    logic [FEAT_ADD_LANES-1:0]          add_valid;
    usk_run_feat_t [FEAT_ADD_LANES-1:0] add;
    logic [FEAT_MERGE_LANES-1:0]        merge_valid;
    usk_merge_t [FEAT_MERGE_LANES-1:0]  merge;
    logic [FEAT_CLOSE_LANES-1:0]        close_valid;
    usk_close_t [FEAT_CLOSE_LANES-1:0]  close;
    logic                               progress_valid;
    usk_progress_t                      progress;
    logic                               frame_end_valid;
    usk_frame_end_t                     frame_end;
  } usk_featop_t;

  // ===========================================================================
  // Per-label feature record as the store keeps it
  // ===========================================================================
  localparam int unsigned F_AREA_W = 32;
  localparam int unsigned F_GSUM_W = 40;
  localparam int unsigned F_SUM_W = 64;
  localparam int unsigned F_DIAG_W = 15;
  localparam int unsigned F_QUAD_W = 28;

  // x + y and x - y + MAX_HEIGHT, both unsigned
  typedef struct packed {
    logic [F_AREA_W-1:0] area;
    logic [COL_W-1:0]    x_min;
    logic [COL_W-1:0]    x_max;
    logic [ROW_W-1:0]    y_min;
    logic [ROW_W-1:0]    y_max;
    logic [F_GSUM_W-1:0] gray_sum;
    logic [PIX_W-1:0]    gray_min;
    logic [PIX_W-1:0]    gray_max;
    logic [F_SUM_W-1:0]  sum_x;
    logic [F_SUM_W-1:0]  sum_y;
    logic [F_SUM_W-1:0]  sum_x2;
    logic [F_SUM_W-1:0]  sum_y2;
    logic [F_SUM_W-1:0]  sum_xy;
    logic [F_DIAG_W-1:0] xpy_min;
    logic [F_DIAG_W-1:0] xpy_max;
    logic [F_DIAG_W-1:0] xmy_min;
    logic [F_DIAG_W-1:0] xmy_max;
    logic [F_QUAD_W-1:0] q1;
    logic [F_QUAD_W-1:0] q2;
    logic [F_QUAD_W-1:0] q3;
    logic [F_QUAD_W-1:0] qd;
  } usk_feat_t;

  // ===========================================================================
  // Provisional IDs of the label image
  // ===========================================================================
  localparam int unsigned PID_W = 16;
  localparam int unsigned PID_COUNT_W = PID_W + 1;
  localparam logic [PID_W-1:0] PID_NONE = '1;
  localparam int unsigned REMAP_ENTRIES = 1 << PID_W;
  // IDs a frame may give. Record indices then leave 0xFFFE and 0xFFFF free.
  localparam int unsigned PID_MAX_IDS = REMAP_ENTRIES - 2;

  // Finished components leave the store and the completion up to two a
  // clock, the rate at which the labeler closes them. Their label frees and
  // remap entries also go up to two a clock.
  localparam int unsigned DONE_LANES = 2;

  // Finished component or frame end, from the store to the filter. last_end
  // is the end column of the component's rightmost run on its bottom row.
  // On a frame end, pid_count is the number of IDs the frame asked for,
  // saturating at 65,536, and pid is unused.
  typedef struct packed {
    logic                   frame_end;
    logic [LABEL_W-1:0]     label;
    logic [SLOT_W-1:0]      slot;
    logic                   poison;
    usk_feat_t              feat;
    logic [COL_W-1:0]       last_end;
    usk_frame_end_t         end_info;
    logic [PID_W-1:0]       pid;
    logic [PID_COUNT_W-1:0] pid_count;
  } usk_done_t;

  // Labeled run for the label image, a progress mark, or the frame's end
  // after its last run. A mark has x_start and x_end at its column and no ID.
  // On a frame end, row is the frame's last row and the run fields are unused.
  typedef struct packed {
    logic              frame_end;
    logic              mark;
    logic              row_end;
    logic [SLOT_W-1:0] slot;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  x_start;
    logic [COL_W-1:0]  x_end;
    logic [PID_W-1:0]  pid;
  } usk_limg_run_t;

  // Remap entry write: a merged ID names its winner's ID, a completed root
  // its record index or PID_NONE
  typedef enum logic {
    REMAP_ID     = 1'b0,
    REMAP_RECORD = 1'b1
  } usk_remap_kind_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [PID_W-1:0]  pid;
    usk_remap_kind_e   kind;
    logic [PID_W-1:0]  value;
  } usk_remap_t;

  // Completed root, or the frame end that starts the frame's remap pass once
  // its last record has been formed. On a frame end only entry.slot,
  // pid_count and poisoned are used. poisoned is set when any record of the
  // frame was poisoned, and the pass then writes the whole table as PID_NONE.
  typedef struct packed {
    logic                   frame_end;
    usk_remap_t             entry;
    logic [PID_COUNT_W-1:0] pid_count;
    logic                   poisoned;
  } usk_remap_done_t;

  // ===========================================================================
  // Records
  // ===========================================================================
  localparam int unsigned REC_BITS = 512;
  localparam int unsigned REC_BYTES = REC_BITS / 8;
  localparam int unsigned HIST_BINS = 256;
  localparam int unsigned HIST_BIN_W = 32;
  localparam int unsigned HIST_RECS = HIST_BINS * HIST_BIN_W / REC_BITS;

  typedef enum logic [1:0] {
    KIND_COMPONENT = 2'd0,
    KIND_FRAME_END = 2'd1
  } usk_rec_kind_e;

  typedef struct packed {
    logic [1:0]    reserved;
    logic          overflowed;
    logic          poisoned;
    logic          incomplete;
    logic          border;
    usk_rec_kind_e kind;
  } usk_rec_flags_t;

  // Component record, bit 0 of flags is bit 0 of the record
  typedef struct packed {
    logic signed [25:0] euler;
    logic [26:0]        quad_diag;
    logic [26:0]        quad_edge;
    logic [26:0]        quad_corner;
    logic [13:0]        span_xmy;
    logic [13:0]        span_xpy;
    logic [49:0]        sum_xy;
    logic [50:0]        sum_y2;
    logic [50:0]        sum_x2;
    logic [37:0]        sum_y;
    logic [37:0]        sum_x;
    logic [37:0]        gray_sum;
    logic [11:0]        gray_max;
    logic [11:0]        gray_min;
    logic [12:0]        y_max;
    logic [12:0]        y_min;
    logic [12:0]        x_max;
    logic [12:0]        x_min;
    logic [26:0]        area;
    usk_rec_flags_t     flags;
  } usk_comp_rec_t;

  // Frame-end record status bits
  typedef struct packed {
    logic [6:0] reserved;
    logic       dropped_before;
    logic       label_image_valid;
    logic       histogram;
    logic       timeout;
    logic       early_sof;
    logic       long_line;
    logic       short_line;
    logic       overflowed;
    logic       truncated;
  } usk_frame_status_t;

  typedef struct packed {
    logic [225:0]   reserved;
    logic [16:0]    ids;
    logic [15:0]    ecc_uncorrected;
    logic [15:0]    ecc_corrected;
    logic [26:0]    unlabeled;
    logic [26:0]    fg_pixels;
    logic [26:0]    filtered;
    logic [26:0]    components;
    logic [12:0]    last_row;
    logic [13:0]    height;
    logic [13:0]    width;
    logic [15:0]    status;
    logic [15:0]    seq;
    logic [7:0]     set;
    logic [7:0]     camera;
    logic [23:0]    records;
    logic [7:0]     reserved_flags;
    usk_rec_flags_t flags;
  } usk_end_rec_t;

  // Record queue entry; camera and sequence travel beside the 512 bits
  typedef enum logic [1:0] {
    ENTRY_COMPONENT = 2'd0,
    ENTRY_HISTOGRAM = 2'd1,
    ENTRY_FRAME_END = 2'd2
  } usk_entry_e;

  typedef struct packed {
    usk_entry_e          kind;
    logic [SLOT_W-1:0]   slot;
    logic [CAM_W-1:0]    cam;
    logic [SEQ_W-1:0]    seq;
    logic [REC_BITS-1:0] data;
  } usk_rec_entry_t;

  // ===========================================================================
  // Errors, ECC and injection
  // ===========================================================================
  typedef enum logic [4:0] {
    ERR_NONE          = 5'd0,
    ERR_SHORT_LINE    = 5'd1,
    ERR_LONG_LINE     = 5'd2,
    ERR_NO_SOF        = 5'd3,
    ERR_EARLY_SOF     = 5'd4,
    ERR_EXTRA_LINE    = 5'd5,
    ERR_TIMEOUT       = 5'd6,
    ERR_ECC_DOUBLE    = 5'd7,
    ERR_EXHAUSTED     = 5'd8,
    ERR_RING_FULL     = 5'd9,
    ERR_SLVERR        = 5'd10,
    ERR_DECERR        = 5'd11,
    ERR_STRAY_RESP    = 5'd12,
    ERR_WATCH_FULL    = 5'd13,
    ERR_LIMG_FULL     = 5'd14,
    ERR_RESTART_DROP  = 5'd15,
    ERR_RELABEL_DROP  = 5'd16,
    ERR_RELABEL_ABORT = 5'd17,
    ERR_RELABEL_READ  = 5'd18,
    ERR_RELABEL_WRITE = 5'd19
  } usk_err_code_e;

  typedef struct packed {
    usk_err_code_e    code;
    logic [CAM_W-1:0] cam;
    logic [SEQ_W-1:0] seq;
    logic [15:0]      detail;
  } usk_err_t;

  // Protected memories, as numbered in the injection register
  typedef enum logic [2:0] {
    MEM_EQUIV  = 3'd0,
    MEM_PARENT = 3'd1,
    MEM_LOG    = 3'd2,
    MEM_FEAT   = 3'd3,
    MEM_FREE   = 3'd4,
    MEM_MARK   = 3'd5
  } usk_mem_e;
  localparam int unsigned MEMS = 6;

  typedef struct packed {
    logic       arm;
    usk_mem_e   mem;
    logic       double_bit;
    logic [9:0] bit_a;
    logic [9:0] bit_b;
  } usk_inject_t;

  // ===========================================================================
  // SECDED
  // ===========================================================================
  // Check bits of an extended Hamming code over data_w bits
  function automatic int unsigned secded_check_w(input int unsigned data_w);
    int unsigned r;
    r = 2;
    while ((1 << (r - 1)) < data_w + r) r++;
    return r;
  endfunction

  function automatic int unsigned secded_code_w(input int unsigned data_w);
    return data_w + secded_check_w(data_w);
  endfunction

  // Codeword width of each memory that INJECT reaches, 0 for numbers not used.
  // The data widths follow the table entry, the merge-log entry, the feature
  // word, the free-list entry (label less its list number) and the run index.
  function automatic int unsigned mem_code_w(input int unsigned memory);
    case (memory)
      0, 1:    return secded_code_w(LABEL_W + RANK_W);
      2:       return secded_code_w(2 * LABEL_W + RANK_W + 1);
      3:       return secded_code_w(64);
      4:       return secded_code_w(LABEL_W - 3);
      5:       return secded_code_w($clog2(MAX_WIDTH / 2));
      default: return 0;
    endcase
  endfunction

  // Uncorrectable errors of one memory in one clock, as the labeling core
  // reports them, and the errors that its error queue can lose in one clock
  localparam int unsigned ECC_EVENT_W = 4;
  localparam int unsigned ECC_LOST_W = 6;

  // ===========================================================================
  // Internal register bus
  // ===========================================================================
  localparam int unsigned CSR_ADDR_W = 16;
  localparam int unsigned CSR_DATA_W = 32;

  // ===========================================================================
  // AXI4 manager
  // ===========================================================================
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Relabel reads and final-image writes; records use the camera number
  localparam logic [AXI_ID_W-1:0] RELABEL_ID = 4'd4;

  // ===========================================================================
  // Register fields seen by the units
  // ===========================================================================
  localparam int unsigned RING_W = 24;
  localparam int unsigned STRIDE_W = 24;
  localparam int unsigned COUNT_W = 32;

  typedef struct packed {
    logic                  enable;
    logic [SET_W-1:0]      select;
    logic [AXI_ADDR_W-1:0] ring_base;
    logic [RING_W-1:0]     ring_size;
    logic [RING_W-1:0]     ring_tail;
    logic                  restart;
    logic [AXI_ADDR_W-1:0] limg_base;
    logic [STRIDE_W-1:0]   limg_stride;
    logic [AXI_ADDR_W-1:0] remap_base;
    logic [AXI_ADDR_W-1:0] final_base;
    logic [STRIDE_W-1:0]   final_stride;
  } usk_cam_cfg_t;

  typedef struct packed {
    logic [RING_W-1:0] head;
    logic              halted;
    logic              frame_done;
    logic              drop;
    logic              halt;
  } usk_cam_stat_t;

  // ===========================================================================
  // In-flight frame slots
  // ===========================================================================
  // Each unit indexes this array with the slot carried by a row or record
  typedef struct packed {
    logic                  busy;
    usk_tag_t              tag;
    usk_ctx_t              ctx;
    logic                  cut;
    logic [ROW_W-1:0]      cut_row;
    logic [COL_W-1:0]      cut_col;
    usk_frame_status_t     status;
    logic [AXI_ADDR_W-1:0] limg_base;
    logic [STRIDE_W-1:0]   limg_stride;
    logic [AXI_ADDR_W-1:0] remap_base;
    logic [AXI_ADDR_W-1:0] final_base;
    logic [STRIDE_W-1:0]   final_stride;
  } usk_slot_t;

  // ===========================================================================
  // Relabel engine
  // ===========================================================================
  localparam int unsigned RELABEL_JOBS = 4;
  localparam int unsigned RELABEL_JOBS_W = $clog2(RELABEL_JOBS + 1);

  typedef enum logic [2:0] {
    RELABEL_NONE        = 3'd0,
    RELABEL_DONE        = 3'd1,
    RELABEL_DROPPED     = 3'd2,
    RELABEL_ABORTED     = 3'd3,
    RELABEL_INVALID     = 3'd4,
    RELABEL_READ_ERROR  = 3'd5,
    RELABEL_WRITE_ERROR = 3'd6
  } usk_relabel_outcome_e;

  // A job's end, for its camera's status register and interrupt
  typedef struct packed {
    logic                 ended;
    logic                 dropped;
    logic [SEQ_W-1:0]     seq;
    usk_relabel_outcome_e outcome;
  } usk_relabel_stat_t;

  // ===========================================================================
  // APB register map (byte addresses)
  // ===========================================================================
  localparam int unsigned APB_ADDR_W = 16;

  // Block code and release number read from ID
  localparam logic [15:0] ID_BLOCK = 16'h5553;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd1;
  localparam logic [31:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_ERR_IRQ = 16'h0010;
  localparam logic [15:0] REG_ERR_IRQ_EN = 16'h0014;
  localparam logic [15:0] REG_ERRLOG_COUNT = 16'h0020;
  localparam logic [15:0] REG_ERRLOG_HEAD0 = 16'h0024;
  localparam logic [15:0] REG_ERRLOG_HEAD1 = 16'h0028;
  localparam logic [15:0] REG_ERRLOG_POP = 16'h002C;
  localparam logic [15:0] REG_ECC_CORR = 16'h0030;
  localparam logic [15:0] REG_ECC_UNCORR = 16'h0034;
  localparam logic [15:0] REG_INJECT = 16'h0038;
  localparam logic [15:0] REG_INJECT_BITS = 16'h003C;
  localparam logic [15:0] REG_LUT_ADDR = 16'h0040;
  localparam logic [15:0] REG_LUT_DATA = 16'h0044;

  // Camera blocks at CAM_BASE + cam * CAM_STRIDE
  localparam logic [15:0] CAM_BASE = 16'h0100;
  localparam logic [15:0] CAM_STRIDE = 16'h0080;
  localparam logic [15:0] CAM_CTRL = 16'h0000;
  localparam logic [15:0] CAM_SELECT = 16'h0004;
  localparam logic [15:0] CAM_RING_BASE_LO = 16'h0008;
  localparam logic [15:0] CAM_RING_BASE_HI = 16'h000C;
  localparam logic [15:0] CAM_RING_SIZE = 16'h0010;
  localparam logic [15:0] CAM_RING_HEAD = 16'h0014;
  localparam logic [15:0] CAM_RING_TAIL = 16'h0018;
  localparam logic [15:0] CAM_STATUS = 16'h001C;
  localparam logic [15:0] CAM_IRQ = 16'h0020;
  localparam logic [15:0] CAM_IRQ_EN = 16'h0024;
  localparam logic [15:0] CAM_FRAMES = 16'h0028;
  localparam logic [15:0] CAM_DROPS = 16'h002C;
  localparam logic [15:0] CAM_TRUNCS = 16'h0030;
  localparam logic [15:0] CAM_LIMG_BASE_LO = 16'h0034;
  localparam logic [15:0] CAM_LIMG_BASE_HI = 16'h0038;
  localparam logic [15:0] CAM_LIMG_STRIDE = 16'h003C;
  localparam logic [15:0] CAM_REMAP_BASE_LO = 16'h0040;
  localparam logic [15:0] CAM_REMAP_BASE_HI = 16'h0044;
  localparam logic [15:0] CAM_SEQ = 16'h0048;
  localparam logic [15:0] CAM_FINAL_BASE_LO = 16'h004C;
  localparam logic [15:0] CAM_FINAL_BASE_HI = 16'h0050;
  localparam logic [15:0] CAM_FINAL_STRIDE = 16'h0054;
  localparam logic [15:0] CAM_RELABEL_STATUS = 16'h0058;
  localparam logic [15:0] CAM_RELABEL_DROPS = 16'h005C;

  // Context sets at SET_BASE + cam * 0x400 + set * SET_STRIDE
  localparam logic [15:0] SET_BASE = 16'h1000;
  localparam logic [15:0] SET_STRIDE = 16'h0080;
  localparam logic [15:0] SET_FRAME_SIZE = 16'h0000;
  localparam logic [15:0] SET_TIMEOUT = 16'h0004;
  localparam logic [15:0] SET_THRESH = 16'h0008;
  localparam logic [15:0] SET_CLASSIFY = 16'h000C;
  localparam logic [15:0] SET_ROI_ENABLE = 16'h0010;
  localparam logic [15:0] SET_MORPH = 16'h0014;
  localparam logic [15:0] SET_AREA_MIN = 16'h0018;
  localparam logic [15:0] SET_AREA_MAX = 16'h001C;
  localparam logic [15:0] SET_OPTIONS = 16'h0020;
  localparam logic [15:0] SET_ROI_BASE = 16'h0040;

endpackage
