// =============================================================================
// usk_feat_rules.sv : feature operation stream rules, labeler to store
// =============================================================================

// CHECK sets the direction of the rules. "assert" holds the labeler to them
// and takes the completion's frees as given, "assume" takes the stream as
// given and holds the completion to its frees, "sim" checks both with
// concurrent assertions in the simulator, and "none" only gives the label
// states.
module usk_feat_rules
  import usk_pkg::*;
#(
    parameter string CHECK = "sim"
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      featop_valid,
    input  logic                                      featop_ready,
    input  usk_featop_t                               featop_data,
    input  logic        [DONE_LANES-1:0]              free_valid,
    input  logic                                      free_ready,
    input  logic        [DONE_LANES-1:0][LABEL_W-1:0] free_label,
    output logic        [    LABELS-1:0]              open,
    output logic        [    LABELS-1:0][ SLOT_W-1:0] frame,
    output logic        [    LABELS-1:0]              closed
);

  // ===========================================================================
  // Label states
  // ===========================================================================
  // open: fresh add seen, not yet merged away or closed. closed: closed and
  // not yet freed. frame: the slot of the label's fresh add.
  logic                  take;
  logic [DONE_LANES-1:0] free_take;

  assign take      = featop_valid && featop_ready;
  assign free_take = free_valid & {DONE_LANES{free_ready}};

  // Adds come first, then merges in lane order, then closes, then the end
  logic [        LABELS-1:0]             open_added;
  logic [        LABELS-1:0][SLOT_W-1:0] frame_added;
  logic [FEAT_MERGE_LANES:0][LABELS-1:0] open_merged;
  logic [        LABELS-1:0]             open_closed;

  always_comb begin
    open_added  = open;
    frame_added = frame;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (featop_data.add_valid[i] && featop_data.add[i].fresh) begin
        open_added[featop_data.add[i].label]  = 1'b1;
        frame_added[featop_data.add[i].label] = featop_data.add[i].slot;
      end
    end

    open_merged[0] = open_added;
    for (int i = 0; i < FEAT_MERGE_LANES; i++) begin
      open_merged[i+1] = open_merged[i];
      if (featop_data.merge_valid[i]) open_merged[i+1][featop_data.merge[i].loser] = 1'b0;
    end

    open_closed = open_merged[FEAT_MERGE_LANES];
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
      if (featop_data.close_valid[i]) open_closed[featop_data.close[i].label] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open   <= '0;
      closed <= '0;
    end else begin
      if (take) begin
        open <= open_closed;
        for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
          if (featop_data.close_valid[i]) closed[featop_data.close[i].label] <= 1'b1;
        end
      end
      for (int l = 0; l < DONE_LANES; l++) begin
        if (free_take[l]) closed[free_label[l]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) frame <= frame_added;
  end

  // ===========================================================================
  // Held operation
  // ===========================================================================
  // Lanes that are not valid are left out, as their fields can be unknown
  // in the simulator
  logic        held;
  usk_featop_t shown;
  usk_featop_t held_data;
  logic        hold_ok;

  always_comb begin
    shown = featop_data;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (!featop_data.add_valid[i]) shown.add[i] = '0;
    end
    for (int i = 0; i < FEAT_MERGE_LANES; i++) begin
      if (!featop_data.merge_valid[i]) shown.merge[i] = '0;
    end
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
      if (!featop_data.close_valid[i]) shown.close[i] = '0;
    end
    if (!featop_data.progress_valid) shown.progress = '0;
    if (!featop_data.frame_end_valid) shown.frame_end = '0;
  end

  always_ff @(posedge clk) begin
    held      <= rst_n && featop_valid && !featop_ready;
    held_data <= shown;
  end

  assign hold_ok = !held || (featop_valid && shown == held_data);

  // ===========================================================================
  // Rules
  // ===========================================================================
  logic [  FEAT_ADD_LANES-1:0] add_ok;
  logic [FEAT_MERGE_LANES-1:0] merge_ok;
  logic [FEAT_CLOSE_LANES-1:0] close_ok;
  logic                        end_ok;
  logic                        clean;
  logic                        free_ok;

  // A fresh add takes a label that is neither open nor waiting for its free,
  // and no other lane of the operation takes it fresh. Later adds, merges
  // and closes name open labels of the same frame.
  //
  // An add is a run of the current row, whose area is its length, or a
  // tally of zero area, and a fresh add is never a tally. The runs of one
  // operation share a row and do not overlap. The store relies on both: it
  // drops an add with no area and no tally, which for a fresh label would
  // keep the record of the label's last use, and it joins two runs of one
  // label in a run-sized area field.
  for (genvar i = 0; i < FEAT_ADD_LANES; i++) begin : g_add
    usk_run_feat_t add;
    logic          twice;
    logic          apart;
    logic          sized;
    logic          good;

    assign add   = featop_data.add[i];
    assign sized = add.area == RUN_AREA_W'(add.x_end) - RUN_AREA_W'(add.x_start) + RUN_AREA_W'(1);

    always_comb begin
      twice = 1'b0;
      apart = 1'b1;
      for (int j = 0; j < FEAT_ADD_LANES; j++) begin
        if (j != i && featop_data.add_valid[j] && featop_data.add[j].fresh &&
            featop_data.add[j].label == add.label) begin
          twice = 1'b1;
        end
        if (j != i && featop_data.add_valid[j] && featop_data.add[j].area != '0 &&
            add.area != '0) begin
          apart = apart && featop_data.add[j].row == add.row &&
              (featop_data.add[j].x_end < add.x_start || add.x_end < featop_data.add[j].x_start);
        end
      end
    end

    always_comb begin
      good = add.label != NO_LABEL && add.x_start <= add.x_end && apart &&
          (sized || (add.area == '0 && !add.fresh));
      if (add.fresh) begin
        good = good && !open[add.label] && !closed[add.label] && !twice;
      end else begin
        good = good && open_added[add.label] && frame_added[add.label] == add.slot;
      end
    end

    assign add_ok[i] = !featop_valid || !featop_data.add_valid[i] || good;
  end

  for (genvar i = 0; i < FEAT_MERGE_LANES; i++) begin : g_merge
    usk_merge_t merge;

    assign merge = featop_data.merge[i];
    assign merge_ok[i] = !featop_valid || !featop_data.merge_valid[i] ||
        (merge.winner != merge.loser &&
         open_merged[i][merge.winner] && open_merged[i][merge.loser] &&
         frame_added[merge.winner] == frame_added[merge.loser]);
  end

  for (genvar i = 0; i < FEAT_CLOSE_LANES; i++) begin : g_close
    usk_close_t close;
    logic       twice;

    assign close = featop_data.close[i];

    always_comb begin
      twice = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (featop_data.close_valid[j] && featop_data.close[j].label == close.label) twice = 1'b1;
      end
    end

    assign close_ok[i] = !featop_valid || !featop_data.close_valid[i] ||
        (open_merged[FEAT_MERGE_LANES][close.label] && !twice &&
         frame_added[close.label] == close.slot);
  end

  // A frame ends once none of its labels is open
  always_comb begin
    end_ok = 1'b1;
    if (featop_valid && featop_data.frame_end_valid) begin
      for (int l = 0; l < LABELS; l++) begin
        if (open_closed[l] && frame_added[l] == featop_data.frame_end.slot) end_ok = 1'b0;
      end
    end
  end

  // No poisoned operation, which only an uncorrectable error makes
  always_comb begin
    clean = 1'b1;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (featop_valid && featop_data.add_valid[i] && featop_data.add[i].poison) clean = 1'b0;
    end
    for (int i = 0; i < FEAT_MERGE_LANES; i++) begin
      if (featop_valid && featop_data.merge_valid[i] && featop_data.merge[i].poison) clean = 1'b0;
    end
  end

  // The completion offers only closed labels, and frees each once, so never
  // one label on both lanes
  always_comb begin
    free_ok = !(free_valid[0] && free_valid[1] && free_label[0] == free_label[1]);
    for (int l = 0; l < DONE_LANES; l++) begin
      if (free_valid[l] && !closed[free_label[l]]) free_ok = 1'b0;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  // Any other value than the two proof directions elaborates the concurrent
  // assertions, which the proof front end refuses
  if (CHECK == "assert") begin : g_assert
    always_comb begin
      if (rst_n) begin
        p_hold : assert (hold_ok);
        p_add : assert (add_ok == '1);
        p_merge : assert (merge_ok == '1);
        p_close : assert (close_ok == '1);
        p_end : assert (end_ok);
        p_clean : assert (clean);
        a_free_closed : assume (free_ok);
      end
    end

  end else if (CHECK == "assume") begin : g_assume
    always_comb begin
      if (rst_n) begin
        a_hold : assume (hold_ok);
        a_add : assume (add_ok == '1);
        a_merge : assume (merge_ok == '1);
        a_close : assume (close_ok == '1);
        a_end : assume (end_ok);
        a_clean : assume (clean);
        p_free_closed : assert (free_ok);
      end
    end

  end else if (CHECK == "none") begin : g_none
    // Label states only, for a checker that compares them with its own
    logic unused_ok;
    assign unused_ok = hold_ok ^ (^add_ok) ^ (^merge_ok) ^ (^close_ok) ^ end_ok ^ clean ^ free_ok;

  end else begin : g_sim
    // Each property names its clock and reset, because Verilator does not
    // build a default clocking block inside a generate block
    p_hold :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) hold_ok)
    else $error("usk_feat_rules: feature operation changed or dropped while held");

    for (genvar i = 0; i < FEAT_ADD_LANES; i++) begin : g_add
      p_add :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n)) add_ok[i])
      else $error("usk_feat_rules: add lane %0d breaks the stream rules", i);
    end

    for (genvar i = 0; i < FEAT_MERGE_LANES; i++) begin : g_merge
      p_merge :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n)) merge_ok[i])
      else $error("usk_feat_rules: merge lane %0d of a label that is not open", i);
    end

    for (genvar i = 0; i < FEAT_CLOSE_LANES; i++) begin : g_close
      p_close :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n)) close_ok[i])
      else $error("usk_feat_rules: close lane %0d of a label that is not open", i);
    end

    p_end :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) end_ok)
    else $error("usk_feat_rules: frame ended with a component still open");

    p_free_closed :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) free_ok)
    else $error("usk_feat_rules: completion offers a label that is not closed");

    // An injected uncorrectable error poisons operations by design, so clean
    // is left to the proofs, which inject none
    logic unused_clean;
    assign unused_clean = clean;
  end

endmodule
