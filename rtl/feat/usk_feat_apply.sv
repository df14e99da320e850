// =============================================================================
// usk_feat_apply.sv : two-stage record update of one lane
// =============================================================================

module usk_feat_apply
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        prep_valid,
    // Only the kind, fresh, chain, poison and slot are used before the first stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  usk_fop_ctl_t                                prep_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [SOURCES_FWD-1:0]              prep_select,
    input  usk_fop_run_t                                prep_run,
    input  usk_frec_t                                   chain_rec,
    input  logic         [      PID_W-1:0]              chain_pid,
    input  logic                                        in_valid,
    input  usk_fop_ctl_t                                in_ctl,
    input  usk_frec_t                                   ram_rec,
    input  logic                                        ram_double,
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
  // Preparation
  // ===========================================================================
  // One cycle ahead of the first stage, the delta is built and every source
  // of the old record that is already known is picked: a write issued three
  // to six cycles before, taken one stage earlier in the lanes, or the
  // identity record of a fresh label. The first stage then chooses among
  // five registers only.
  typedef enum int unsigned {
    OLD_RAM  = 0,
    OLD_MID  = 1,
    OLD_OUT  = 2,
    OLD_BASE = 2 + LANES_UPD
  } usk_old_e;

  localparam int unsigned OLD_SOURCES = OLD_BASE + 1;

  usk_frec_t                   base_next;
  usk_frec_t                   delta_next;
  logic      [OLD_SOURCES-1:0] source_next;
  usk_frec_t                   base_rec;
  usk_frec_t                   delta_rec;
  logic      [OLD_SOURCES-1:0] source;
  logic      [      PID_W-1:0] extra_pid;

  always_comb begin
    base_next            = '0;
    source_next          = '0;
    source_next[OLD_MID] = prep_select[SRC_MID];
    for (int l = 0; l < LANES_UPD; l++) begin
      source_next[OLD_OUT+l] = prep_select[SRC_OUT+l];
      for (int i = 0; i < HISTORY; i++) begin
        if (prep_select[SRC_HISTORY+LANES_UPD*i+l]) begin
          base_next             = base_next | ((i == 0) ? lane_out_rec[l] : lane_history[l][i-1]);
          source_next[OLD_BASE] = 1'b1;
        end
      end
    end
    if (prep_ctl.fresh) begin
      base_next             = frec_identity();
      base_next.pid         = prep_run.pid;
      base_next.slot        = prep_ctl.slot;
      source_next           = '0;
      source_next[OLD_BASE] = 1'b1;
    end
    source_next[OLD_RAM] = source_next == '0;

    // A folded loser carries the runs folded with it, or an empty run, and
    // a close carries its label's last tally
    if (prep_ctl.kind == OP_ADD || prep_ctl.kind == OP_FOLD || prep_ctl.kind == OP_CLOSE)
      delta_next = frec_from_run(prep_run, prep_ctl.poison, prep_ctl.slot);
    else if (prep_ctl.chain) delta_next = chain_rec;
    else delta_next = frec_identity();
  end

  always_ff @(posedge clk) begin
    if (prep_valid) begin
      base_rec  <= base_next;
      delta_rec <= delta_next;
      source    <= source_next;
      extra_pid <= chain_pid;
    end
  end

  // ===========================================================================
  // First stage
  // ===========================================================================
  usk_frec_t              ram_old;
  usk_frec_t              old_rec;
  usk_frec_t              low_rec;
  logic      [SPLITS-1:0] low_carry;
  usk_high_t              delta_high;

  // A record with an uncorrectable word gives up its ID, so that a damaged
  // ID or slot never reaches the label image
  always_comb begin
    ram_old        = ram_rec;
    ram_old.poison = ram_rec.poison || ram_double;
    if (ram_double) ram_old.pid = PID_NONE;
  end

  always_comb begin
    logic [FREC_W-1:0] pick;
    pick = (source[OLD_RAM] ? FREC_W'(ram_old) : '0) | (source[OLD_MID] ? FREC_W'(mid_rec) : '0) |
        (source[OLD_BASE] ? FREC_W'(base_rec) : '0);
    for (int l = 0; l < LANES_UPD; l++) begin
      pick = pick | (source[OLD_OUT+l] ? FREC_W'(lane_out_rec[l]) : '0);
    end
    old_rec        = usk_frec_t'(pick);
    delta_high     = frec_high(delta_rec);
    low_rec        = frec_combine_low(old_rec, delta_rec, low_carry);
    low_rec.poison = low_rec.poison || in_ctl.poison;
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
      mid_forward    <= source[OLD_MID];
      mid_takes_out  <= source[OLD_MID];
      mid_rec        <= low_rec;
      mid_carry      <= low_carry;
      mid_old_high   <= frec_high(old_rec);
      mid_delta_high <= delta_high;
      mid_other_high <= delta_high;
      mid_loser_pid  <= delta_rec.pid;
      mid_extra_pid  <= extra_pid;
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
      plain_sum[i] = add_high(mid_old_high[i], mid_delta_high[i], mid_carry[i]);
      out_sum[i]   = add_high(out_high[i], mid_other_high[i], mid_carry[i]);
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
