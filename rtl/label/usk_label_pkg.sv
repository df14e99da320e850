// =============================================================================
// usk_label_pkg.sv : labeler internal event and run types
// =============================================================================

package usk_label_pkg;
  import usk_pkg::*;

  // Runs in a row never exceed half the width
  localparam int unsigned RUNS = MAX_WIDTH / 2;
  localparam int unsigned RUN_IDX_W = $clog2(RUNS);

  // One run or piece from a transfer, with the transfer's progress fields on
  // its last event. A transfer without runs gives one event with no piece.
  typedef struct packed {
    logic              has_piece;
    usk_run_t          piece;
    logic              has_marker;
    logic [COL_W-1:0]  scan_col;
    logic              row_end;
    logic [ROW_W-1:0]  row;
    logic [SLOT_W-1:0] slot;
    logic              first_row;
    logic              last_row;
    logic              flush;
  } usk_lab_event_t;

  // Run list entry: whole run and the label it ended with
  typedef struct packed {
    logic [COL_W-1:0]   x_start;
    logic [COL_W-1:0]   x_end;
    logic [LABEL_W-1:0] label;
    logic [RANK_W-1:0]  rank;
  } usk_lab_run_t;

  // Upper run after its root lookup
  typedef struct packed {
    logic [COL_W-1:0]   x_start;
    logic [COL_W-1:0]   x_end;
    logic [LABEL_W-1:0] root;
    logic [RANK_W-1:0]  rank;
    logic               marked;
    logic               poison;
  } usk_lab_upper_t;

  typedef struct packed {
    logic [RUN_QUAD_W-1:0] q1;
    logic [RUN_QUAD_W-1:0] q2;
  } usk_lab_tally_t;

endpackage
