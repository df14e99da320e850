// =============================================================================
// usk_label_geometry.sv : sweep compares of pieces against the upper window
// =============================================================================

module usk_label_geometry
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Head events and the pieces that can reach the head lanes next cycle
    input  usk_lab_event_t [ LAB_LANES-1:0]                 event_data,
    input  logic           [           5:0][     COL_W-1:0] event_ahead_start,
    input  logic           [           5:0][     COL_W-1:0] event_ahead_end,
    input  logic           [ LAB_LANES-1:0][           5:0] event_ahead_pick,
    // Window entries that can reach a slot next cycle
    input  logic           [           4:0][     COL_W-1:0] slot_ahead_start,
    input  logic           [           4:0][     COL_W-1:0] slot_ahead_end,
    // Steps of this cycle and the row counts
    input  logic           [           1:0]                 takes,
    input  logic           [           1:0]                 passes_total,
    input  logic                                            row_begin,
    input  logic                                            row_finish,
    input  logic           [   RUN_IDX_W:0]                 run_count,
    input  logic           [   RUN_IDX_W:0]                 upper_count,
    input  logic           [   RUN_IDX_W:0]                 passed,
    // Registered compares for the next cycle's step plan
    output logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0] left,
    output logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0] right,
    output logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0] covers,
    output logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0] beyond,
    output logic           [LAB_WINDOW-1:0]                 exists,
    output logic           [           3:0]                 left_equal,
    output logic           [LAB_WINDOW-1:0]                 scan_ok
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  // Compares are made a cycle early for every piece and entry that can reach
  // a lane or a slot, and the shifts of this cycle pick the registered
  // results. This keeps the compares out of the loop through the step plan
  // and the queue shifts.
  localparam int unsigned WINDOW = LAB_WINDOW;
  localparam int unsigned AHEAD_EVENTS = 6;
  localparam int unsigned AHEAD_SLOTS = WINDOW + 2;
  localparam int unsigned SCAN_CANDS = 3;
  localparam int unsigned LEFT_FLAGS = WINDOW + 4;

  logic [       COL_W-1:0]                  scan_seen;
  logic [AHEAD_EVENTS-1:0][AHEAD_SLOTS-1:0] pair_left;
  logic [AHEAD_EVENTS-1:0][AHEAD_SLOTS-1:0] pair_right;
  logic [AHEAD_EVENTS-1:0][AHEAD_SLOTS-1:0] pair_covers;
  logic [AHEAD_EVENTS-1:0][AHEAD_SLOTS-1:0] pair_beyond;
  logic [ AHEAD_SLOTS-1:0][ SCAN_CANDS-1:0] pair_scan;
  logic [  SCAN_CANDS-1:0][      COL_W-1:0] scan_cand;
  logic [  LEFT_FLAGS-1:0]                  base_above;
  logic [  LEFT_FLAGS-1:0]                  base_equal;
  logic [     RUN_IDX_W:0]                  left_base;

  // Touch test for 8-connectivity: c <= b + 1 and d >= a - 1
  always_comb begin
    scan_cand[0] = scan_seen;
    scan_cand[1] = event_data[0].scan_col;
    scan_cand[2] = event_data[1].scan_col;
    for (int event_index = 0; event_index < AHEAD_EVENTS; event_index++) begin
      logic [COL_W:0] start_m1;
      logic [COL_W:0] end_p1;
      start_m1 = {1'b0, event_ahead_start[event_index]} - (COL_W + 1)'(1);
      end_p1   = {1'b0, event_ahead_end[event_index]} + (COL_W + 1)'(1);
      for (int entry = 0; entry < AHEAD_SLOTS; entry++) begin
        pair_left[event_index][entry] = (event_ahead_start[event_index] != '0) &&
            ({1'b0, slot_ahead_end[entry]} < start_m1);
        pair_right[event_index][entry] = {1'b0, slot_ahead_start[entry]} > end_p1;
        pair_covers[event_index][entry] = slot_ahead_end[entry] <= event_ahead_end[event_index];
        pair_beyond[event_index][entry] = slot_ahead_end[entry] >= event_ahead_end[event_index];
      end
    end
    for (int entry = 0; entry < AHEAD_SLOTS; entry++) begin
      for (int cand = 0; cand < SCAN_CANDS; cand++) begin
        pair_scan[entry][cand] =
            ({1'b0, slot_ahead_end[entry]} + (COL_W + 1)'(1)) <= {1'b0, scan_cand[cand]};
      end
    end
  end

  // Upper runs left in the row, against each count that can pass this cycle
  always_comb begin
    logic [RUN_IDX_W:0] count_next;
    count_next = row_finish ? run_count : upper_count;
    left_base  = count_next - (row_begin ? '0 : passed);
    for (int flag = 0; flag < LEFT_FLAGS; flag++) begin
      base_above[flag] = left_base > (RUN_IDX_W + 1)'(flag);
      base_equal[flag] = left_base == (RUN_IDX_W + 1)'(flag);
    end
  end

  // ===========================================================================
  // Compare results for the next cycle
  // ===========================================================================
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        logic [AHEAD_SLOTS-1:0] pick_left;
        logic [AHEAD_SLOTS-1:0] pick_right;
        logic [AHEAD_SLOTS-1:0] pick_covers;
        logic [AHEAD_SLOTS-1:0] pick_beyond;
        pick_left   = '0;
        pick_right  = '0;
        pick_covers = '0;
        pick_beyond = '0;
        for (int event_index = 0; event_index < AHEAD_EVENTS; event_index++) begin
          if (event_ahead_pick[lane][event_index]) begin
            pick_left   = pick_left | pair_left[event_index];
            pick_right  = pick_right | pair_right[event_index];
            pick_covers = pick_covers | pair_covers[event_index];
            pick_beyond = pick_beyond | pair_beyond[event_index];
          end
        end
        case (passes_total)
          2'd1: begin
            left[lane][slot]   <= pick_left[slot+1];
            right[lane][slot]  <= pick_right[slot+1];
            covers[lane][slot] <= pick_covers[slot+1];
            beyond[lane][slot] <= pick_beyond[slot+1];
          end
          2'd2: begin
            left[lane][slot]   <= pick_left[slot+2];
            right[lane][slot]  <= pick_right[slot+2];
            covers[lane][slot] <= pick_covers[slot+2];
            beyond[lane][slot] <= pick_beyond[slot+2];
          end
          default: begin
            left[lane][slot]   <= pick_left[slot];
            right[lane][slot]  <= pick_right[slot];
            covers[lane][slot] <= pick_covers[slot];
            beyond[lane][slot] <= pick_beyond[slot];
          end
        endcase
      end
    end
  end

  // The scan column that a taken marker brings in is picked as it is stored
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exists     <= '0;
      left_equal <= 4'b0001;
      scan_ok    <= '0;
    end else begin
      logic [1:0] scan_pick;
      scan_pick = 2'd0;
      for (int lane = 0; lane < LAB_LANES; lane++) begin
        if ((takes > 2'(lane)) && event_data[lane].has_marker &&
            (event_data[lane].scan_col > scan_seen)) begin
          scan_pick = 2'(lane + 1);
        end
      end
      for (int slot = 0; slot < WINDOW; slot++) begin
        exists[slot] <= base_above[slot+int'(passes_total)];
        case (passes_total)
          2'd1:    scan_ok[slot] <= !row_begin && pair_scan[slot+1][scan_pick];
          2'd2:    scan_ok[slot] <= !row_begin && pair_scan[slot+2][scan_pick];
          default: scan_ok[slot] <= !row_begin && pair_scan[slot][scan_pick];
        endcase
      end
      for (int flag = 0; flag < 4; flag++) begin
        left_equal[flag] <= base_equal[flag+int'(passes_total)];
      end
    end
  end

  // ===========================================================================
  // Scan column
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_seen <= '0;
    end else if (row_begin) begin
      scan_seen <= '0;
    end else begin
      for (int lane = 0; lane < LAB_LANES; lane++) begin
        if ((takes > 2'(lane)) && event_data[lane].has_marker &&
            (event_data[lane].scan_col > scan_seen)) begin
          scan_seen <= event_data[lane].scan_col;
        end
      end
    end
  end

endmodule
