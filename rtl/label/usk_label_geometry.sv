// =============================================================================
// usk_label_geometry.sv : sweep compares of pieces against the upper window
// =============================================================================

module usk_label_geometry
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // Head events and the pieces that can reach the head lanes next cycle
    input  usk_lab_event_t [ LAB_LANES-1:0]                      event_data,
    input  logic           [           5:0][     COL_W-1:0]      event_ahead_start,
    input  logic           [           5:0][     COL_W-1:0]      event_ahead_end,
    input  logic           [           3:0][ LAB_LANES-1:0][5:0] event_ahead_pick,
    // Window entries that can reach a slot next cycle
    input  logic           [           4:0][     COL_W-1:0]      slot_ahead_start,
    input  logic           [           4:0][     COL_W-1:0]      slot_ahead_end,
    // Steps of this cycle and the row counts
    input  logic           [           1:0]                      takes,
    input  logic           [           1:0]                      passes_total,
    input  logic                                                 row_begin,
    input  logic                                                 row_finish,
    input  logic           [   RUN_IDX_W:0]                      run_count,
    input  logic           [   RUN_IDX_W:0]                      upper_count,
    input  logic           [   RUN_IDX_W:0]                      passed,
    // Registered compares for the next cycle's step plan
    output logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0]      left,
    output logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0]      right,
    output logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0]      covers,
    output logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0]      beyond,
    output logic           [LAB_WINDOW-1:0]                      exists,
    output logic           [           3:0]                      left_equal,
    output logic           [LAB_WINDOW-1:0]                      scan_ok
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

  // Touch test for 8-connectivity: c <= b + 1 and d >= a - 1. The ones are
  // added on the window's side, whose entries come from registers, because
  // the pieces pushed this cycle come straight from the input. The compares
  // are written as a tree of bit groups, which synthesis otherwise builds as
  // a ripple chain on the path from the input.
  localparam int unsigned CMP_W = 2 ** $clog2(COL_W + 1);

  function automatic logic below(input logic [COL_W:0] a, input logic [COL_W:0] b);
    logic [CMP_W-1:0] wide_a;
    logic [CMP_W-1:0] wide_b;
    logic [CMP_W-1:0] less;
    logic [CMP_W-1:0] same;
    wide_a = CMP_W'(a);
    wide_b = CMP_W'(b);
    less   = ~wide_a & wide_b;
    same   = ~(wide_a ^ wide_b);
    for (int span = 1; span < CMP_W; span = span * 2) begin
      for (int group = 0; group < CMP_W; group = group + 2 * span) begin
        less[group] = less[group+span] || (same[group+span] && less[group]);
        same[group] = same[group+span] && same[group];
      end
    end
    return less[0];
  endfunction

  logic [AHEAD_SLOTS-1:0][COL_W:0] slot_end_p1;
  logic [AHEAD_SLOTS-1:0][COL_W:0] slot_start_m1;

  always_comb begin
    scan_cand[0] = scan_seen;
    scan_cand[1] = event_data[0].scan_col;
    scan_cand[2] = event_data[1].scan_col;
    for (int entry = 0; entry < AHEAD_SLOTS; entry++) begin
      slot_end_p1[entry]   = {1'b0, slot_ahead_end[entry]} + (COL_W + 1)'(1);
      slot_start_m1[entry] = {1'b0, slot_ahead_start[entry] - COL_W'(1)};
    end
    for (int event_index = 0; event_index < AHEAD_EVENTS; event_index++) begin
      logic [COL_W:0] event_start;
      logic [COL_W:0] event_end;
      event_start = {1'b0, event_ahead_start[event_index]};
      event_end   = {1'b0, event_ahead_end[event_index]};
      for (int entry = 0; entry < AHEAD_SLOTS; entry++) begin
        pair_left[event_index][entry] = below(slot_end_p1[entry], event_start);
        pair_right[event_index][entry] = (slot_ahead_start[entry] != '0) &&
            below(event_end, slot_start_m1[entry]);
        pair_covers[event_index][entry] = !below(event_end, {1'b0, slot_ahead_end[entry]});
        pair_beyond[event_index][entry] = !below({1'b0, slot_ahead_end[entry]}, event_end);
      end
    end
    for (int entry = 0; entry < AHEAD_SLOTS; entry++) begin
      for (int cand = 0; cand < SCAN_CANDS; cand++) begin
        pair_scan[entry][cand] = !below({1'b0, scan_cand[cand]}, slot_end_p1[entry]);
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
  // Results are formed for every count of takes and passes, so the step plan
  // of this cycle only selects one set
  logic [3:0][3:0][LAB_LANES-1:0][WINDOW-1:0] cand_left;
  logic [3:0][3:0][LAB_LANES-1:0][WINDOW-1:0] cand_right;
  logic [3:0][3:0][LAB_LANES-1:0][WINDOW-1:0] cand_covers;
  logic [3:0][3:0][LAB_LANES-1:0][WINDOW-1:0] cand_beyond;
  logic [3:0][3:0][   WINDOW-1:0]             cand_scan;

  always_comb begin
    for (int take = 0; take < 4; take++) begin
      logic [1:0] scan_pick;
      scan_pick = 2'd0;
      for (int lane = 0; lane < LAB_LANES; lane++) begin
        if ((take > lane) && event_data[lane].has_marker &&
            (event_data[lane].scan_col > scan_seen)) begin
          scan_pick = 2'(lane + 1);
        end
      end
      // Three passes select the same entries as none
      for (int pass = 0; pass < 4; pass++) begin
        int unsigned shift;
        shift = (pass == 3) ? 0 : pass;
        for (int slot = 0; slot < WINDOW; slot++) begin
          cand_scan[take][pass][slot] = !row_begin && pair_scan[slot+shift][scan_pick];
        end
        for (int lane = 0; lane < LAB_LANES; lane++) begin
          for (int slot = 0; slot < WINDOW; slot++) begin
            cand_left[take][pass][lane][slot]   = 1'b0;
            cand_right[take][pass][lane][slot]  = 1'b0;
            cand_covers[take][pass][lane][slot] = 1'b0;
            cand_beyond[take][pass][lane][slot] = 1'b0;
            for (int event_index = 0; event_index < AHEAD_EVENTS; event_index++) begin
              if (event_ahead_pick[take][lane][event_index]) begin
                cand_left[take][pass][lane][slot] |= pair_left[event_index][slot+shift];
                cand_right[take][pass][lane][slot] |= pair_right[event_index][slot+shift];
                cand_covers[take][pass][lane][slot] |= pair_covers[event_index][slot+shift];
                cand_beyond[take][pass][lane][slot] |= pair_beyond[event_index][slot+shift];
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    left   <= cand_left[takes][passes_total];
    right  <= cand_right[takes][passes_total];
    covers <= cand_covers[takes][passes_total];
    beyond <= cand_beyond[takes][passes_total];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exists     <= '0;
      left_equal <= 4'b0001;
      scan_ok    <= '0;
    end else begin
      scan_ok <= cand_scan[takes][passes_total];
      for (int slot = 0; slot < WINDOW; slot++) begin
        exists[slot] <= base_above[slot+int'(passes_total)];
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
