// =============================================================================
// usk_labeler_chk.sv : labeler handshake, rank and allocation checks
// =============================================================================

module usk_labeler_chk
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    // Run stream and feature operations
    input logic                            runs_valid,
    input logic                            runs_ready,
    input usk_runbeat_t                    runs_data,
    input logic                            featop_valid,
    input logic                            featop_ready,
    input usk_featop_t                     featop_data,
    // Operations as assembled, and the room signal to the sweep
    input logic                            ops_push,
    input usk_featop_t                     ops_next,
    input logic                            ops_go,
    input logic         [3:0]              ops_read,
    input logic         [2:0]              ops_places,
    // Merge decisions with both ranks, two per clock
    input logic         [1:0]              merge_valid,
    input logic         [1:0][LABEL_W-1:0] merge_source,
    input logic         [1:0][LABEL_W-1:0] merge_target,
    input logic         [1:0][ RANK_W-1:0] merge_target_rank,
    input logic         [1:0][ RANK_W-1:0] merge_source_rank,
    // Allocation, completion and merged-away labels
    input logic         [1:0]              alloc_take,
    input logic         [1:0][LABEL_W-1:0] alloc_label,
    input logic         [1:0]              close_valid,
    input logic         [1:0][LABEL_W-1:0] close_label,
    input logic         [1:0]              loser_valid,
    input logic         [1:0][LABEL_W-1:0] loser_label,
    // Rightmost-run table writes and the reads that count, by row parity
    input logic                            mark_parity,
    input logic         [1:0]              mark_we,
    input logic         [1:0][  LABEL_W:0] mark_waddr,
    input logic         [1:0]              mark_read,
    input logic         [1:0][  LABEL_W:0] mark_raddr
);

  int failures = 0;

  // A testbench that breaks the tally rule on purpose gives
  // +expect_tally_ahead and reads tally_ahead_count at the end
  bit expect_tally_ahead;
  int tally_ahead_count = 0;

  initial expect_tally_ahead = $test$plusargs("expect_tally_ahead");

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  default clocking @(posedge clk);
  endclocking
  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_runs_held :
  assert property (runs_valid && !runs_ready |=> runs_valid && $stable(runs_data))
  else fail("usk_labeler: run stream changed before ready");

  a_featop_held :
  assert property (featop_valid && !featop_ready |=> featop_valid && $stable(featop_data))
  else fail("usk_labeler: feature operation changed before ready");

  a_featop_known :
  assert property (featop_valid |-> !$isunknown(
      featop_data.add_valid
  ) && !$isunknown(
      featop_data.merge_valid
  ) && !$isunknown(
      featop_data.close_valid
  ))
  else fail("usk_labeler: unknown feature operation valid bits");

  // ===========================================================================
  // Operation queue
  // ===========================================================================
  // The labeler holds four operations
  localparam int unsigned OPS_PLACES = 4;

  usk_featop_t ops_held  [$];
  int unsigned ops_count;
  logic        ops_order;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ops_held.delete();
      ops_count <= 0;
      ops_order <= 1'b1;
    end else begin
      ops_order <= 1'b1;
      if (featop_valid && featop_ready) begin
        ops_order <= (ops_held.size() != 0) && (featop_data === ops_held[0]);
        if (ops_held.size() != 0) void'(ops_held.pop_front());
      end
      if (ops_push) ops_held.push_back(ops_next);
      ops_count <= ops_count + int'(ops_push) - int'(featop_valid && featop_ready);
    end
  end

  a_featop_order :
  assert property (ops_order)
  else fail("usk_labeler: feature operation left out of order or changed");

  a_featop_no_bubble :
  assert property (featop_valid == (ops_count != 0))
  else fail("usk_labeler: feature operation valid does not match the operations held");

  a_featop_room :
  assert property (ops_count <= OPS_PLACES)
  else fail("usk_labeler: more feature operations than places");

  a_featop_go :
  assert property (ops_go |-> ops_count <= OPS_PLACES - 2)
  else fail("usk_labeler: go with fewer than two free places");

  // The port shows the place at a one-hot read pointer
  a_featop_places :
  assert property (ops_places == 3'(ops_count))
  else fail("usk_labeler: operation queue count does not match the operations held");

  a_featop_place_free :
  assert property (ops_push && ops_places == 3'(OPS_PLACES) |-> featop_valid && featop_ready)
  else fail("usk_labeler: operation written over a place still held");

  a_featop_read_onehot :
  assert property ($onehot(ops_read))
  else fail("usk_labeler: operation read pointer not one-hot");

  a_featop_read_held :
  assert property (!(featop_valid && featop_ready) |=> $stable(ops_read))
  else fail("usk_labeler: operation read pointer moved without a transfer");

  a_featop_read_step :
  assert property (featop_valid && featop_ready |=> ops_read == $past({ops_read[2:0], ops_read[3]}))
  else fail("usk_labeler: operation read pointer did not step on a transfer");

  // ===========================================================================
  // Allocation
  // ===========================================================================
  // A label is live from allocation until it is closed or merged away
  logic [LABELS-1:0] live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_take[lane]) live[alloc_label[lane]] <= 1'b1;
        if (close_valid[lane]) live[close_label[lane]] <= 1'b0;
        if (loser_valid[lane]) live[loser_label[lane]] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Label order
  // ===========================================================================
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_merge_rank :
    assert property (merge_valid[lane] |->
                     (merge_target_rank[lane] < merge_source_rank[lane]) &&
                     (merge_source[lane] != merge_target[lane]) &&
                     (merge_source[lane] != NO_LABEL) && (merge_target[lane] != NO_LABEL))
    else fail("usk_labeler: merge does not keep the lower-ranked root");

    a_alloc_free :
    assert property (alloc_take[lane] |-> (alloc_label[lane] != NO_LABEL) &&
                     !live[alloc_label[lane]])
    else fail("usk_labeler: label allocated while live");

    a_close_live :
    assert property (close_valid[lane] |-> live[close_label[lane]])
    else fail("usk_labeler: close of a label that is not live");

    a_loser_live :
    assert property (loser_valid[lane] |-> live[loser_label[lane]])
    else fail("usk_labeler: merged-away label is not live");
  end

  // The two merges of a clock link distinct roots and never chain, because
  // the link lookups replay them in parallel
  a_merge_star :
  assert property (merge_valid[0] && merge_valid[1] |->
                   (merge_source[0] != merge_source[1]) &&
                   (merge_source[0] != merge_target[1]) && (merge_source[1] != merge_target[0]))
  else fail("usk_labeler: merges of one clock chain");

  a_merge_order :
  assert property (merge_valid[1] |-> merge_valid[0])
  else fail("usk_labeler: second merge lane used alone");

  a_alloc_pair :
  assert property (alloc_take[0] && alloc_take[1] |-> alloc_label[0] != alloc_label[1])
  else fail("usk_labeler: one label allocated twice in a clock");

  // ===========================================================================
  // Tallies against the scan column
  // ===========================================================================
  // The n-th tally of a row belongs to the n-th whole run of the row before.
  // The run encoder closes an upper run in the beat of its last pixel, and a
  // run that opens in that beat holds the scan column back to the column
  // before the beat. A tally may lead the scan column by that much and no
  // more.
  logic               runs_take;
  logic               row_side;
  logic [  COL_W-1:0] run_end      [2][RUNS];
  logic [RUN_IDX_W:0] run_total;
  logic [RUN_IDX_W:0] upper_total;
  logic [RUN_IDX_W:0] tally_total;
  logic [        1:0] run_closed;
  logic               scan_valid;
  logic [  COL_W-1:0] scan_high;
  logic [  COL_W-1:0] scan_now;
  logic [        1:0] tally_known;
  logic [        1:0] tally_behind;

  assign runs_take = runs_valid && runs_ready;

  always_comb begin
    logic [RUN_IDX_W:0] index;
    logic [    COL_W:0] beat_start;
    scan_now = runs_data.scan_col;
    if (scan_valid && (scan_high > runs_data.scan_col)) scan_now = scan_high;
    for (int lane = 0; lane < 2; lane++) begin
      run_closed[lane]  = runs_data.run[lane].valid && !runs_data.run[lane].open;
      index             = tally_total + (RUN_IDX_W + 1)'((lane == 1) && runs_data.tally[0].valid);
      tally_known[lane] = index < upper_total;
      beat_start        = '0;
      if (tally_known[lane]) begin
        beat_start = {1'b0, run_end[!row_side][index[RUN_IDX_W-1:0]][COL_W-1:LANE_W], LANE_W'(0)};
      end
      tally_behind[lane] = ({1'b0, scan_now} + (COL_W + 1)'(1)) >= beat_start;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_side    <= 1'b0;
      run_total   <= '0;
      upper_total <= '0;
      tally_total <= '0;
      scan_valid  <= 1'b0;
    end else if (runs_take) begin
      tally_total <= tally_total + (RUN_IDX_W + 1)'(runs_data.tally[0].valid) +
          (RUN_IDX_W + 1)'(runs_data.tally[1].valid);
      scan_valid <= 1'b1;
      run_total <= run_total + (RUN_IDX_W + 1)'(run_closed[0]) + (RUN_IDX_W + 1)'(run_closed[1]);
      if (runs_data.row_end) begin
        row_side <= !row_side;
        upper_total <= run_total + (RUN_IDX_W + 1)'(run_closed[0]) +
            (RUN_IDX_W + 1)'(run_closed[1]);
        run_total <= '0;
        tally_total <= '0;
        scan_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (runs_take) begin
      scan_high <= scan_now;
      if (run_closed[0]) begin
        run_end[row_side][run_total[RUN_IDX_W-1:0]] <= runs_data.run[0].x_end;
      end
      if (run_closed[1]) begin
        run_end[row_side][run_total[RUN_IDX_W-1:0]+RUN_IDX_W'(run_closed[0])] <=
            runs_data.run[1].x_end;
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_tally
    a_tally_upper :
    assert property (runs_take && runs_data.tally[lane].valid |-> tally_known[lane])
    else fail("usk_labeler: tally without an upper run");

    a_tally_scan :
    assert property (runs_take && runs_data.tally[lane].valid |-> tally_behind[lane])
    else begin
      tally_ahead_count++;
      if (!expect_tally_ahead) fail("usk_labeler: tally ahead of the scan column");
    end
  end

  // ===========================================================================
  // Runs to the feature store
  // ===========================================================================
  // The store folds the runs of one label in a transfer into one update, so
  // a run must not overlap the last run of its label on its row. A fresh
  // label has no run before.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  x_start;
    logic [COL_W-1:0]  x_end;
  } span_t;

  logic                       featop_take;
  logic  [        LABELS-1:0] span_valid;
  span_t                      span_last   [LABELS];
  logic  [FEAT_ADD_LANES-1:0] run_add;
  span_t [FEAT_ADD_LANES-1:0] run_span;
  logic  [FEAT_ADD_LANES-1:0] run_overlap;

  assign featop_take = featop_valid && featop_ready;

  always_comb begin
    for (int lane = 0; lane < FEAT_ADD_LANES; lane++) begin
      run_add[lane] = featop_take && featop_data.add_valid[lane] &&
          (featop_data.add[lane].area != '0);
      run_span[lane] = '{
          slot: featop_data.add[lane].slot,
          row: featop_data.add[lane].row,
          x_start: featop_data.add[lane].x_start,
          x_end: featop_data.add[lane].x_end
      };
    end
    for (int lane = 0; lane < FEAT_ADD_LANES; lane++) begin
      logic                prior_valid;
      span_t               prior;
      logic  [LABEL_W-1:0] label;
      label       = featop_data.add[lane].label;
      prior_valid = !featop_data.add[lane].fresh && span_valid[label];
      prior       = span_last[label];
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (run_add[earlier] && (featop_data.add[earlier].label == label)) begin
          prior_valid = 1'b1;
          prior       = run_span[earlier];
        end
      end
      run_overlap[lane] = run_add[lane] && prior_valid && (prior.slot == run_span[lane].slot) &&
          (prior.row == run_span[lane].row) && (prior.x_start <= run_span[lane].x_end) &&
          (run_span[lane].x_start <= prior.x_end);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_valid <= '0;
    end else begin
      for (int lane = 0; lane < FEAT_ADD_LANES; lane++) begin
        if (run_add[lane]) span_valid[featop_data.add[lane].label] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FEAT_ADD_LANES; lane++) begin
      if (run_add[lane]) span_last[featop_data.add[lane].label] <= run_span[lane];
    end
  end

  for (genvar lane = 0; lane < FEAT_ADD_LANES; lane++) begin : g_span
    a_run_overlap :
    assert property (!run_overlap[lane])
    else fail("usk_labeler: two overlapping runs of one label on one row");
  end

  // ===========================================================================
  // Rightmost-run table
  // ===========================================================================
  // Each half of the table holds the rows of one parity. The half that a new
  // row writes is cleared here, so a read must find its root written in the
  // row before.
  logic [LABELS-1:0] mark_written  [2];
  logic              mark_parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_written[0] <= '0;
      mark_written[1] <= '0;
      mark_parity_q   <= 1'b0;
    end else begin
      mark_parity_q <= mark_parity;
      if (mark_parity != mark_parity_q) mark_written[mark_parity] <= '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (mark_we[lane])
          mark_written[mark_waddr[lane][LABEL_W]][mark_waddr[lane][LABEL_W-1:0]] <= 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_mark
    a_mark_row :
    assert property (mark_read[lane] |->
                     mark_written[mark_raddr[lane][LABEL_W]][mark_raddr[lane][LABEL_W-1:0]])
    else fail("usk_labeler: rightmost run read for a root not written in the row before");
  end

endmodule
