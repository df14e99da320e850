// =============================================================================
// usk_completion_chk.sv : record queue, label free and area checks
// =============================================================================

module usk_completion_chk
  import usk_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 256,
    parameter int unsigned ECC_SOURCES = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic           [ECC_SOURCES-1:0] ecc_corr,
    input logic           [ECC_SOURCES-1:0] ecc_uncorr,
    input logic                             done_valid,
    input logic                             done_ready,
    input usk_done_t                        done_data,
    input logic                             push_valid,
    input logic                             push_ready,
    input usk_rec_entry_t                   push_entry,
    input logic                             rec_valid,
    input logic                             rec_ready,
    input usk_rec_entry_t                   rec_data,
    input logic                             free_valid,
    input logic                             free_ready,
    input logic           [    LABEL_W-1:0] free_label,
    input logic                             c2_drop,
    input logic                             c2_pushed
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH + 1) + 1;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned FG_W = 27;
  localparam int unsigned TALLY_W = 16;
  localparam logic [SUM_W-1:0] TALLY_MAX = SUM_W'({TALLY_W{1'b1}});

  logic done_take;
  logic push_take;
  logic pop_take;
  logic free_take;

  assign done_take = done_valid && done_ready;
  assign push_take = push_valid && push_ready;
  assign pop_take  = rec_valid && rec_ready;
  assign free_take = free_valid && free_ready;

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_done_stable :
  assert property (@(posedge clk) done_valid && !done_ready |=> done_valid && $stable(done_data))
  else $error("done changed while held");

  a_rec_stable :
  assert property (@(posedge clk) rec_valid && !rec_ready |=> rec_valid && $stable(rec_data))
  else $error("record changed while held");

  a_free_stable :
  assert property (@(posedge clk) free_valid && !free_ready |=> free_valid && $stable(free_label))
  else $error("free changed while held");

  a_push_stable :
  assert property (@(posedge clk) push_valid && !push_ready |=> push_valid && $stable(push_entry))
  else $error("queue entry changed while held");

  // ===========================================================================
  // Record queue
  // ===========================================================================
  logic [FILL_W-1:0] fill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
    end else begin
      fill <= fill + FILL_W'(push_take) - FILL_W'(pop_take);
    end
  end

  a_queue_bound :
  assert property (@(posedge clk) fill <= FILL_W'(QUEUE_DEPTH))
  else $error("record queue holds %0d entries", fill);

  // ===========================================================================
  // One free per completed label, after its record is queued
  // ===========================================================================
  logic [LABELS-1:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      if (free_take) owed[free_label] <= 1'b0;
      if (done_take && !done_data.frame_end) owed[done_data.label] <= 1'b1;
    end
  end

  a_free_owed :
  assert property (@(posedge clk) free_take |-> owed[free_label])
  else $error("label %0d freed without a finished record", free_label);

  a_done_not_owed :
  assert property (@(posedge clk)
      done_take && !done_data.frame_end |-> !owed[done_data.label] ||
      (free_take && free_label == done_data.label))
  else $error("label %0d finished twice without a free", done_data.label);

  a_free_after_push :
  assert property (@(posedge clk) free_take |-> c2_drop || c2_pushed || push_take)
  else $error("label freed before its record entered the queue");

  // ===========================================================================
  // Area sum at every frame end
  // ===========================================================================
  // Record areas, filtered areas and unlabeled pixels must add up to fg_pixels
  logic         [SLOTS-1:0][SUM_W-1:0] area_sum;
  logic         [SLOTS-1:0][SUM_W-1:0] fg_expected;
  /* verilator lint_off UNUSEDSIGNAL */
  usk_end_rec_t                        end_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  assign end_rec = push_entry.data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      area_sum    <= '0;
      fg_expected <= '0;
    end else if (done_take) begin
      if (done_data.frame_end) begin
        area_sum[done_data.slot] <= '0;
        fg_expected[done_data.slot] <= area_sum[done_data.slot] +
            {{(SUM_W - AREA_W) {1'b0}}, done_data.end_info.unlabeled};
      end else begin
        area_sum[done_data.slot] <= area_sum[done_data.slot] + done_data.feat.area;
      end
    end
  end

  a_area_sum :
  assert property (@(posedge clk)
      push_take && push_entry.kind == ENTRY_FRAME_END |->
      end_rec.fg_pixels == fg_expected[push_entry.slot][FG_W-1:0])
  else
    $error(
        "frame end fg_pixels %0d, records and unlabeled add to %0d",
        end_rec.fg_pixels,
        fg_expected[push_entry.slot]
    );

  // ===========================================================================
  // ECC counts at every frame end
  // ===========================================================================
  // Events up to the cycle before a frame end is taken belong to that frame end
  logic [SUM_W-1:0]              corr_run;
  logic [SUM_W-1:0]              uncorr_run;
  logic [SUM_W-1:0]              corr_next;
  logic [SUM_W-1:0]              uncorr_next;
  logic [SLOTS-1:0][TALLY_W-1:0] corr_expected;
  logic [SLOTS-1:0][TALLY_W-1:0] uncorr_expected;

  assign corr_next   = corr_run + SUM_W'($countones(ecc_corr));
  assign uncorr_next = uncorr_run + SUM_W'($countones(ecc_uncorr));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_run        <= '0;
      uncorr_run      <= '0;
      corr_expected   <= '0;
      uncorr_expected <= '0;
    end else if (done_take && done_data.frame_end) begin
      corr_expected[done_data.slot]   <= corr_run[TALLY_W-1:0];
      uncorr_expected[done_data.slot] <= uncorr_run[TALLY_W-1:0];
      corr_run                        <= SUM_W'($countones(ecc_corr));
      uncorr_run                      <= SUM_W'($countones(ecc_uncorr));
    end else begin
      corr_run   <= corr_next > TALLY_MAX ? TALLY_MAX : corr_next;
      uncorr_run <= uncorr_next > TALLY_MAX ? TALLY_MAX : uncorr_next;
    end
  end

  a_ecc_counts :
  assert property (@(posedge clk)
      push_take && push_entry.kind == ENTRY_FRAME_END |->
      end_rec.ecc_corrected == corr_expected[push_entry.slot] &&
      end_rec.ecc_uncorrected == uncorr_expected[push_entry.slot])
  else
    $error(
        "frame end ECC counts %0d/%0d, expected %0d/%0d",
        end_rec.ecc_corrected,
        end_rec.ecc_uncorrected,
        corr_expected[push_entry.slot],
        uncorr_expected[push_entry.slot]
    );

endmodule
