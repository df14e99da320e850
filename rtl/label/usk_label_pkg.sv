// =============================================================================
// usk_label_pkg.sv : labeler internal event and run types
// =============================================================================

package usk_label_pkg;
  import usk_pkg::*;

  // Runs in a row never exceed half the width
  localparam int unsigned RUNS = MAX_WIDTH / 2;
  localparam int unsigned RUN_IDX_W = $clog2(RUNS);

  // Two current runs, two upper runs and two merges per clock
  localparam int unsigned LAB_LANES = 2;

  // Upper runs that the sweep compares with its lanes each clock
  localparam int unsigned LAB_WINDOW = 3;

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

  // A root label with its rank
  typedef struct packed {
    logic [LABEL_W-1:0] label;
    logic [RANK_W-1:0]  rank;
  } usk_lab_star_t;

  // One link of a root into a lower-ranked root
  typedef struct packed {
    logic               valid;
    logic [LABEL_W-1:0] source;
    logic [LABEL_W-1:0] target;
    logic [RANK_W-1:0]  rank;
  } usk_lab_merge_t;

  typedef usk_lab_merge_t [LAB_LANES-1:0] usk_lab_merges_t;

  // The merges of one clock never chain, because each group links to its own
  // lowest-ranked root, so both are compared against the original label
  function automatic usk_lab_star_t lab_follow(input usk_lab_star_t current,
                                               input usk_lab_merges_t merges);
    usk_lab_star_t result;
    result = current;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      if (merges[lane].valid && (merges[lane].source == current.label)) begin
        result = '{merges[lane].target, merges[lane].rank};
      end
    end
    return result;
  endfunction

  // Upper run as it retires
  typedef struct packed {
    logic [LABEL_W-1:0] root;
    logic               marked;
    logic [COL_W-1:0]   x_start;
    logic [COL_W-1:0]   x_end;
    logic               poison;
  } usk_lab_retire_t;

  // Finished piece on its way to the feature operations
  typedef struct packed {
    logic               valid;
    logic [LABEL_W-1:0] label;
    logic               fresh;
    logic               poison;
    usk_run_t           piece;
  } usk_lab_piece_t;

  // Merge log entry, as the flatten replays it
  typedef struct packed {
    logic [LABEL_W-1:0] source;
    logic [LABEL_W-1:0] target;
    logic [RANK_W-1:0]  rank;
    logic               stored;
  } usk_eqt_log_t;

endpackage
