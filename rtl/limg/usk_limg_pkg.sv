// =============================================================================
// usk_limg_pkg.sv : label image and remap table types
// =============================================================================

package usk_limg_pkg;
  import usk_pkg::*;
  import usk_ingress_pkg::last_row_of;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned PIXEL_BYTES = 2;
  localparam int unsigned BEAT_PIXELS = AXI_DATA_W / (8 * PIXEL_BYTES);
  localparam int unsigned BEAT_PIXEL_W = $clog2(BEAT_PIXELS);
  localparam int unsigned ROW_BEAT_W = COL_W - BEAT_PIXEL_W;
  localparam int unsigned BEAT_BYTES_W = $clog2(AXI_STRB_W);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_LEN_W = $clog2(BURST_BEATS);

  // Remap buffers, each banked by the low bits of the ID
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BUFFER_W = $clog2(BUFFERS);
  localparam int unsigned BANKS = BEAT_PIXELS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_DEPTH = REMAP_ENTRIES / BANKS;
  localparam int unsigned BANK_ADDR_W = PID_W - BANK_W;
  localparam int unsigned ENTRY_W = PID_W + 1;

  // Table beats of a frame, one per bank row of eight IDs
  localparam int unsigned GROUP_COUNT_W = BANK_ADDR_W + 1;

  // Bus ports towards the record DMA: image rows, then the remap table
  localparam int unsigned LIMG_PORTS = 2;

  // Entry lanes into the buffers, the store's links ahead of the completed
  // roots, and the depth of each bank's write queue
  localparam int unsigned LINK_LANES = 2;
  localparam int unsigned ENTRY_LANES = LINK_LANES + DONE_LANES;
  localparam int unsigned WRITE_QUEUE = 8;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct packed {
    usk_remap_kind_e  kind;
    logic [PID_W-1:0] value;
  } usk_remap_entry_t;

  // One write into a remap buffer
  typedef struct packed {
    logic [BUFFER_W-1:0]    buffer;
    logic [BANK_W-1:0]      bank;
    logic [BANK_ADDR_W-1:0] addr;
    usk_remap_entry_t       entry;
  } usk_remap_write_t;

  // Data beat of a label image or remap burst
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } usk_limg_beat_t;

  // A burst, pushed with its last beat. An empty descriptor has no beats and
  // only marks the end of a frame's writes.
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BURST_LEN_W-1:0] len;
    logic [CAM_W-1:0]       cam;
    logic [SLOT_W-1:0]      slot;
    logic                   frame_last;
    logic                   empty;
  } usk_limg_desc_t;

  // Remap pass of one frame. A poisoned frame's table is written blank.
  typedef struct packed {
    logic [BUFFER_W-1:0]    buffer;
    logic [SLOT_W-1:0]      slot;
    logic [CAM_W-1:0]       cam;
    logic [PID_COUNT_W-1:0] count;
    logic [AXI_ADDR_W-1:0]  base;
    logic                   poisoned;
  } usk_remap_pass_t;

  // ===========================================================================
  // Functions
  // ===========================================================================
  // Last row that the ingress sends for a frame, from its height and cut point
  function automatic logic [ROW_W-1:0] slot_last_row(
      input logic [HEIGHT_W-1:0] height, input logic cut, input logic [ROW_W-1:0] cut_row,
      input logic [COL_W-1:0] cut_col);
    logic [ROW_W-1:0] last;
    last = last_row_of(height);
    if (cut) begin
      if (cut_col != '0 && cut_row < last) last = cut_row + 1'b1;
      else last = cut_row;
    end
    return last;
  endfunction

endpackage
