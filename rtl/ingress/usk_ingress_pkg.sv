// =============================================================================
// usk_ingress_pkg.sv : ingress buffer sizes and internal beat types
// =============================================================================

package usk_ingress_pkg;
  import usk_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned PORT_DEPTH = 8;
  localparam int unsigned ELASTIC_DEPTH = LINE_BEATS + LINE_BEATS / 4;

  // Only a 3x3 stage needs the gap before a narrower row
  localparam bit WIDTH_HOLD = (NUM_3X3 > 0);

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct packed {
    logic              sof;
    logic              eol;
    logic [AXIS_W-1:0] data;
  } usk_cam_beat_t;

  // Handling of a camera's beats between frames
  typedef enum logic [1:0] {
    DROP_HUNT  = 2'd0,
    DROP_TAIL  = 2'd1,
    DROP_QUIET = 2'd2
  } usk_drop_e;

  // Elastic buffer entry
  typedef struct packed {
    usk_pix4_t         gray;
    logic [LANES-1:0]  in_frame;
    logic [SLOT_W-1:0] slot;
    logic              first_row;
    logic              last_row;
    logic              row_end;
    logic              trunc;
  } usk_ebeat_t;

  // The context copy in a slot already holds the frame size as taken
  function automatic logic [COL_W-1:0] last_col_of(input logic [DIM_W-1:0] width);
    return COL_W'(width - 1'b1);
  endfunction

  function automatic logic [BEAT_W-1:0] last_beat_of(input logic [DIM_W-1:0] width);
    return BEAT_W'(last_col_of(width) >> LANE_W);
  endfunction

  function automatic logic [LANES-1:0] last_lanes_of(input logic [DIM_W-1:0] width);
    logic [LANE_W-1:0] last_lane;
    logic [ LANES-1:0] lanes;
    last_lane = LANE_W'(last_col_of(width));
    for (int i = 0; i < LANES; i++) lanes[i] = (LANE_W'(i) <= last_lane);
    return lanes;
  endfunction

  function automatic logic [ROW_W-1:0] last_row_of(input logic [HEIGHT_W-1:0] height);
    return ROW_W'(height - 1'b1);
  endfunction

endpackage
