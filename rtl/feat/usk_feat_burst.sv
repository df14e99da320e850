// =============================================================================
// usk_feat_burst.sv : hot winner choice and folding of each transfer
// =============================================================================

module usk_feat_burst
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Only labels, flags, rows and areas of the transfer are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  usk_featop_t                          op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [FEAT_ADD_LANES-1:0] add_live,
    input  logic                                 move,
    input  logic                                 acc_done,
    output usk_burst_plan_t                      plan
);

  // A burst whose winner has had no update for this many transfers gives way
  // to another winner that repeats
  localparam int unsigned STALE_LIMIT = 4;
  localparam int unsigned STALE_W = $clog2(STALE_LIMIT + 1);

  // ===========================================================================
  // Burst state
  // ===========================================================================
  // A burst stays open until an operation reads its winner, or until it has
  // gone stale and another winner repeats. It holds the accumulator from its
  // opening until the accumulator reports its sum taken and its capture
  // back, so bursts never overlap.
  logic                      hot;
  logic [       LABEL_W-1:0] hot_label;
  logic                      busy;
  logic                      prev_valid;
  logic [       LABEL_W-1:0] prev_label;
  logic [       STALE_W-1:0] stale;

  // ===========================================================================
  // Candidate and the operations on the target
  // ===========================================================================
  // The candidate is the winner of the first merge, or else the label of the
  // first add. A burst opens on it when it repeats from the transfer before,
  // or when two merges or a merge and an add share it.
  logic                      cand_valid;
  logic [       LABEL_W-1:0] candidate;
  logic [       LABEL_W-1:0] target;
  logic                      true_chain;
  logic [FEAT_ADD_LANES-1:0] add_hit;
  logic [               1:0] win_hit;
  logic                      readers;
  logic                      repeated;
  logic                      repeats;
  logic                      open;
  logic                      flush;
  logic                      folding;
  logic                      gone_stale;

  always_comb begin
    cand_valid = 1'b1;
    candidate  = '0;
    if (op.merge_valid[0]) begin
      candidate = op.merge[0].winner;
    end else if (op.merge_valid[1]) begin
      candidate = op.merge[1].winner;
    end else begin
      cand_valid = 1'b0;
      for (int i = FEAT_ADD_LANES - 1; i >= 0; i--) begin
        if (add_live[i]) begin
          candidate  = op.add[i].label;
          cand_valid = 1'b1;
        end
      end
    end
  end

  assign target     = hot ? hot_label : candidate;
  assign true_chain = &op.merge_valid && op.merge[1].loser == op.merge[0].winner;
  assign repeated   = cand_valid && prev_valid && prev_label == candidate;

  always_comb begin
    readers = op.frame_end_valid;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      add_hit[i] = add_live[i] && op.add[i].label == target;
      if (add_hit[i] && op.add[i].fresh) readers = 1'b1;
    end
    for (int k = 0; k < FEAT_MERGE_LANES; k++) begin
      win_hit[k] = op.merge_valid[k] && op.merge[k].winner == target;
      if (op.merge_valid[k] && op.merge[k].loser == target) readers = 1'b1;
    end
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
      if (op.close_valid[i] && op.close[i].label == target) readers = 1'b1;
    end
    repeats = repeated || win_hit == 2'b11 || (win_hit != '0 && add_hit != '0);
  end

  assign gone_stale = hot && stale == STALE_W'(STALE_LIMIT) && repeated && candidate != hot_label;
  assign open       = !hot && !busy && cand_valid && repeats && !readers && !true_chain;
  assign flush      = hot && (readers || gone_stale);
  assign folding    = (hot && !flush) || open;

  // ===========================================================================
  // Capture and folds
  // ===========================================================================
  // An opening transfer keeps its first update of the winner as a plain
  // operation, whose result brings the winner's ID. Folded runs must share a
  // row, so a run on another row stays plain.
  logic [FEAT_ADD_LANES-1:0] capture_add;
  logic [               1:0] capture_win;
  logic [FEAT_ADD_LANES-1:0] fold_add;
  logic [               1:0] fold_win;

  always_comb begin
    logic             seen;
    logic             row_set;
    logic [ROW_W-1:0] row;
    capture_add = '0;
    capture_win = '0;
    seen        = 1'b0;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (open && add_hit[i] && !seen) capture_add[i] = 1'b1;
      if (add_hit[i]) seen = 1'b1;
    end
    if (open && !seen && win_hit[0]) capture_win[0] = 1'b1;
    else if (open && !seen && win_hit[1]) capture_win[1] = 1'b1;

    fold_add = '0;
    row_set  = 1'b0;
    row      = '0;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (folding && add_hit[i] && !op.add[i].fresh && !capture_add[i]) begin
        if (op.add[i].area == '0) begin
          fold_add[i] = 1'b1;
        end else if (!row_set || op.add[i].row == row) begin
          fold_add[i] = 1'b1;
          row_set     = 1'b1;
          row         = op.add[i].row;
        end
      end
    end
    fold_win = folding && !true_chain ? win_hit & ~capture_win : '0;
  end

  // ===========================================================================
  // Adds joined in pairs
  // ===========================================================================
  // Of two plain adds of one label in lanes 0 and 1, or in lanes 2 and 3,
  // the second rides on the first, such as two pieces of one run or two
  // tallies of one upper root
  logic [1:0] join_add;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      join_add[p] = add_live[2*p] && add_live[2*p+1] &&
          op.add[2*p].label == op.add[2*p+1].label && !op.add[2*p+1].fresh &&
          !fold_add[2*p] && !fold_add[2*p+1] && !capture_add[2*p+1] &&
          (op.add[2*p].area == '0 || op.add[2*p+1].area == '0 ||
           op.add[2*p].row == op.add[2*p+1].row);
    end
  end

  always_comb begin
    plan             = '0;
    plan.flush       = flush;
    plan.open        = open;
    plan.label       = target;
    plan.fold_add    = fold_add;
    plan.fold_win    = fold_win;
    plan.capture_add = capture_add;
    plan.capture_win = capture_win;
    plan.join_add    = join_add;
  end

  // ===========================================================================
  // State update as the transfer moves on
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot        <= 1'b0;
      hot_label  <= '0;
      busy       <= 1'b0;
      prev_valid <= 1'b0;
      prev_label <= '0;
      stale      <= '0;
    end else begin
      if (move && flush) hot <= 1'b0;
      if (move && open) begin
        hot       <= 1'b1;
        hot_label <= candidate;
      end
      if (move && cand_valid) begin
        prev_valid <= 1'b1;
        prev_label <= candidate;
      end
      if (move && (open || add_hit != '0 || win_hit != '0)) begin
        stale <= '0;
      end else if (move && cand_valid && stale != STALE_W'(STALE_LIMIT)) begin
        stale <= stale + 1'b1;
      end
      if (move && open) busy <= 1'b1;
      else if (acc_done) busy <= 1'b0;
    end
  end

endmodule
