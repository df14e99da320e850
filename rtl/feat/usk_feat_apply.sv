// =============================================================================
// usk_feat_apply.sv : two-stage record update of one lane
// =============================================================================

module usk_feat_apply
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        in_valid,
    input  usk_fop_ctl_t                                in_ctl,
    input  logic         [SOURCES_FWD-1:0]              in_select,
    input  usk_frec_t                                   in_delta,
    input  usk_frec_t                                   ram_rec,
    input  logic                                        ram_double,
    input  usk_frec_t                                   value_rec,
    input  logic         [      PID_W-1:0]              value_pid,
    input  usk_frec_t    [  LANES_UPD-1:0]              lane_out_rec,
    input  usk_frec_t    [  LANES_UPD-1:0][HISTORY-1:0] lane_history,
    output logic                                        mid_valid,
    output usk_fop_ctl_t                                mid_ctl,
    output logic                                        mid_forward,
    output logic                                        out_valid,
    output usk_fop_ctl_t                                out_ctl,
    output usk_frec_t                                   out_rec,
    output logic         [      PID_W-1:0]              out_loser_pid,
    output logic         [      PID_W-1:0]              out_extra_pid,
    output usk_frec_t    [    HISTORY-1:0]              history_rec
);

  // ===========================================================================
  // Stage registers
  // ===========================================================================
  // An update of the label just ahead in this lane takes that label's
  // first-stage result and, one stage later, its high halves, so back-to-back
  // updates of one label never wait for the RAM. Older writes still in flight
  // are taken whole from either lane.
  usk_frec_t              mid_rec;
  logic      [SPLITS-1:0] mid_carry;
  usk_high_t              mid_old_high;
  usk_high_t              mid_delta_high;
  usk_high_t              mid_other_high;
  logic                   mid_takes_out;
  logic      [ PID_W-1:0] mid_loser_pid;
  logic      [ PID_W-1:0] mid_extra_pid;

  // ===========================================================================
  // First stage
  // ===========================================================================
  usk_frec_t              old_rec;
  usk_frec_t              delta_rec;
  usk_frec_t              low_rec;
  logic      [SPLITS-1:0] low_carry;
  logic                   forward;
  usk_high_t              delta_high_early;

  always_comb begin
    old_rec        = ram_rec;
    old_rec.poison = ram_rec.poison || ram_double;
    // A record with an uncorrectable word gives up its ID, so that a damaged
    // ID or slot never reaches the label image
    if (ram_double) old_rec.pid = PID_NONE;
    if (in_select[SRC_MID]) old_rec = mid_rec;
    for (int l = 0; l < LANES_UPD; l++) begin
      if (in_select[SRC_OUT+l]) old_rec = lane_out_rec[l];
      for (int i = 0; i < HISTORY; i++) begin
        if (in_select[SRC_HISTORY+LANES_UPD*i+l]) old_rec = lane_history[l][i];
      end
    end
    if (in_ctl.fresh) begin
      old_rec      = frec_identity();
      old_rec.pid  = in_delta.pid;
      old_rec.slot = in_delta.slot;
    end

    if (in_ctl.kind == OP_ADD) begin
      delta_rec        = in_delta;
      delta_high_early = frec_high(in_delta);
    end else if (in_ctl.chain) begin
      delta_rec        = value_rec;
      delta_high_early = frec_high(value_rec);
    end else begin
      delta_rec        = frec_identity();
      delta_high_early = '0;
    end

    low_rec        = frec_combine_low(old_rec, delta_rec, low_carry);
    low_rec.poison = low_rec.poison || in_ctl.poison;
    forward        = in_select[SRC_MID] && !in_ctl.fresh;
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
      mid_takes_out  <= forward;
      mid_rec        <= low_rec;
      mid_carry      <= low_carry;
      mid_old_high   <= frec_high(old_rec);
      mid_delta_high <= delta_high_early;
      mid_other_high <= delta_high_early;
      mid_loser_pid  <= delta_rec.pid;
      mid_extra_pid  <= value_pid;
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
  // the select off the loop from out_rec back to itself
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
      out_ctl       <= mid_ctl;
      out_rec       <= frec_set_high(mid_rec, high_sum);
      out_loser_pid <= mid_loser_pid;
      out_extra_pid <= mid_extra_pid;
    end
  end

  // ===========================================================================
  // Write history
  // ===========================================================================
  always_ff @(posedge clk) begin
    history_rec[0] <= out_rec;
    for (int i = 1; i < HISTORY; i++) history_rec[i] <= history_rec[i-1];
  end

endmodule
