// =============================================================================
// usk_feat_apply.sv : two-stage record update with forwarding
// =============================================================================

module usk_feat_apply
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  usk_fop_ctl_t                   in_ctl,
    input  logic         [SOURCES_FWD-1:0] in_select,
    input  logic                           in_adjacent,
    input  usk_frec_t                      in_delta,
    input  usk_frec_t                      ram_rec,
    input  logic                           ram_double,
    output logic                           mid_valid,
    output usk_fop_ctl_t                   mid_ctl,
    output logic                           mid_forward,
    output logic                           out_valid,
    output usk_fop_ctl_t                   out_ctl,
    output usk_frec_t                      out_rec,
    output usk_wtag_t    [    HISTORY-1:0] history_tag
);

  // ===========================================================================
  // Stage registers
  // ===========================================================================
  // An update of the label just ahead takes that label's first-stage result
  // and, one stage later, its high halves, so back-to-back updates of one label
  // never wait for the RAM. Older writes still in flight are taken whole.
  usk_frec_t               mid_rec;
  logic      [ SPLITS-1:0] mid_carry;
  usk_high_t               mid_old_high;
  usk_high_t               mid_delta_high;
  usk_high_t               mid_other_high;
  logic                    mid_takes_out;
  usk_frec_t               capture;
  usk_frec_t [HISTORY-1:0] history_rec;

  // ===========================================================================
  // First stage
  // ===========================================================================
  usk_frec_t               old_rec;
  usk_frec_t               delta_rec;
  usk_frec_t               low_rec;
  logic      [ SPLITS-1:0] low_carry;
  logic                    forward;
  logic                    chain;
  usk_high_t               delta_high_early;

  always_comb begin
    old_rec        = ram_rec;
    old_rec.poison = ram_rec.poison || ram_double;
    if (in_select[SRC_MID]) old_rec = mid_rec;
    if (in_select[SRC_OUT]) old_rec = out_rec;
    for (int i = 0; i < HISTORY; i++) begin
      if (in_select[SRC_HISTORY+i]) old_rec = history_rec[i];
    end
    if (in_ctl.fresh) old_rec = frec_identity();

    if (in_ctl.kind == OP_ADD) begin
      delta_rec = in_delta;
    end else if (in_ctl.chain) begin
      delta_rec = in_adjacent ? mid_rec : capture;
    end else begin
      delta_rec = frec_identity();
    end

    low_rec        = frec_combine_low(old_rec, delta_rec, low_carry);
    low_rec.poison = low_rec.poison || in_ctl.poison;

    // High halves known now
    forward        = in_select[SRC_MID] && !in_ctl.fresh;
    chain          = in_ctl.chain && in_ctl.kind != OP_ADD;
    if (in_ctl.kind == OP_ADD) begin
      delta_high_early = frec_high(in_delta);
    end else if (chain && !in_adjacent) begin
      delta_high_early = frec_high(capture);
    end else begin
      delta_high_early = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_valid <= 1'b0;
    end else begin
      mid_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mid_ctl        <= in_ctl;
      mid_forward    <= forward;
      mid_takes_out  <= forward || (chain && in_adjacent);
      mid_rec        <= low_rec;
      mid_carry      <= low_carry;
      mid_old_high   <= frec_high(old_rec);
      mid_delta_high <= delta_high_early;
      mid_other_high <= forward ? delta_high_early : frec_high(old_rec);
    end
  end

  // ===========================================================================
  // Second stage
  // ===========================================================================
  usk_high_t out_high;
  usk_high_t plain_sum;
  usk_high_t out_sum;
  usk_high_t high_sum;

  // Both sums are formed and the result is picked after the adders, to keep
  // the select off the loop from out_rec back to itself. A chained update
  // right behind its loser reads the loser's result from out_rec, which holds
  // the same value as capture in that cycle.
  always_comb begin
    out_high = frec_high(out_rec);
    for (int i = 0; i < SPLITS; i++) begin
      plain_sum[i] = mid_old_high[i] + mid_delta_high[i] + HIGH_W'(mid_carry[i]);
      out_sum[i]   = out_high[i] + mid_other_high[i] + HIGH_W'(mid_carry[i]);
    end
    high_sum = mid_takes_out ? out_sum : plain_sum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= mid_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mid_valid) begin
      out_ctl <= mid_ctl;
      out_rec <= frec_set_high(mid_rec, high_sum);
    end
    if (mid_valid && mid_ctl.kind == OP_LOSER) begin
      capture <= frec_set_high(mid_rec, high_sum);
    end
  end

  // ===========================================================================
  // Write history
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_tag <= '0;
    end else begin
      history_tag[0] <= '{out_valid && op_writes(out_ctl.kind), out_ctl.label};
      for (int i = 1; i < HISTORY; i++) history_tag[i] <= history_tag[i-1];
    end
  end

  always_ff @(posedge clk) begin
    history_rec[0] <= out_rec;
    for (int i = 1; i < HISTORY; i++) history_rec[i] <= history_rec[i-1];
  end

endmodule
