// =============================================================================
// usk_relabel_pkg.sv : relabel job, area and table types
// =============================================================================

package usk_relabel_pkg;
  import usk_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned BEAT_PIXELS = AXI_DATA_W / PID_W;
  localparam int unsigned BEAT_PIXEL_W = $clog2(BEAT_PIXELS);
  localparam int unsigned ROW_BEATS_W = DIM_W - BEAT_PIXEL_W + 1;
  localparam int unsigned TABLE_BEATS_W = PID_W - BEAT_PIXEL_W + 1;
  localparam int unsigned LEFT_W = (TABLE_BEATS_W > ROW_BEATS_W) ? TABLE_BEATS_W : ROW_BEATS_W;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned BEAT_ADDR_LSB = $clog2(AXI_STRB_W);
  localparam int unsigned BURST_ADDR_LSB = BEAT_ADDR_LSB + $clog2(BURST_BEATS);
  localparam int unsigned GEN_W = 4;

  // Read bursts outstanding and the read buffer that holds all of them
  localparam int unsigned READS = 4;
  localparam int unsigned READ_BUFFER = READS * BURST_BEATS;
  // Final-image bursts outstanding and the beats buffered for them
  localparam int unsigned WRITES = 8;
  localparam int unsigned WRITE_BUFFER = 64;

  // Relabel table: two copies of four banks by ID[1:0], two entries per word
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned WORD_ENTRIES = BEAT_PIXELS / BANKS;
  localparam int unsigned WORD_W = WORD_ENTRIES * PID_W;
  localparam int unsigned BANK_DEPTH = REMAP_ENTRIES / BEAT_PIXELS;
  localparam int unsigned BANK_ADDR_W = PID_W - BEAT_PIXEL_W;

  // Areas end just below hi, computed one bit wider so that nothing wraps
  localparam int unsigned SPAN_W = AXI_ADDR_W + 1;
  localparam int unsigned REMAP_AREA_BYTES = REMAP_ENTRIES * PID_W / 8;
  localparam int unsigned REMAP_BLOCK_LSB = 6;
  localparam int unsigned REMAP_BLOCK_IDS_W = 5;

  typedef logic [BEAT_PIXELS-1:0][PID_W-1:0] usk_pix8_t;

  typedef struct packed {
    logic [SPAN_W-1:0] lo;
    logic [SPAN_W-1:0] hi;
  } usk_area_t;

  // One job, from the frame's slot and frame-end record
  typedef struct packed {
    logic [CAM_W-1:0]       cam;
    logic [SEQ_W-1:0]       seq;
    logic                   image_valid;
    logic [AXI_ADDR_W-1:0]  limg_base;
    logic [STRIDE_W-1:0]    limg_stride;
    logic [AXI_ADDR_W-1:0]  remap_base;
    logic [AXI_ADDR_W-1:0]  final_base;
    logic [STRIDE_W-1:0]    final_stride;
    logic [DIM_W-1:0]       width;
    logic [HEIGHT_W-1:0]    rows;
    logic [PID_COUNT_W-1:0] ids;
  } usk_relabel_job_t;

  // Beat from the read buffer: a remap table beat or a label image beat
  typedef enum logic {
    BEAT_TABLE = 1'b0,
    BEAT_IMAGE = 1'b1
  } usk_relabel_beat_e;

  typedef struct packed {
    logic [GEN_W-1:0]      gen;
    usk_relabel_beat_e     kind;
    logic [AXI_DATA_W-1:0] data;
  } usk_relabel_rd_t;

  // An empty area overlaps nothing
  function automatic logic overlap(input usk_area_t a, input usk_area_t b);
    return a.lo < a.hi && b.lo < b.hi && a.lo < b.hi && b.lo < a.hi;
  endfunction

  // Beats of a burst that starts at addr: up to the next 256-byte boundary
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BURST_W-1:0] burst_beats(input logic [AXI_ADDR_W-1:0] addr,
                                                     input logic [LEFT_W-1:0] left);
    logic [BURST_W-1:0] room;
    room = BURST_W'(BURST_BEATS) - BURST_W'(addr[BURST_ADDR_LSB-1:BEAT_ADDR_LSB]);
    return (LEFT_W'(room) < left) ? room : BURST_W'(left);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
