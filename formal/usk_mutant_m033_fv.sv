// =============================================================================
// usk_mutant_m033_fv.sv : mutant merge-log count beside the flatten
// =============================================================================

module usk_mutant_m033_fv
  import usk_pkg::*;
  import usk_label_pkg::*;
#(
    parameter int unsigned GROUP_W = 4,
    parameter int unsigned GROUP   = 2 ** GROUP_W,
    parameter bit          COPY    = 1'b0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [ 1:0]              append_valid,
    input logic [ 1:0][LABEL_W-1:0] append_source,
    input logic [ 1:0][LABEL_W-1:0] append_target,
    input logic [ 1:0][ RANK_W-1:0] append_rank,
    input logic [ 1:0]              append_stored,
    input logic                     row_done,
    input logic [ 1:0][  GROUP-1:0] merged_group,
    input logic [ 1:0][  GROUP-1:0] written_group,
    input logic                     table_hold,
    input logic [ 1:0][LABEL_W-1:0] table_parent,
    input logic [ 1:0][ RANK_W-1:0] table_rank,
    input logic [ 1:0]              table_lost,
    input logic                     flat_ready,
    input logic                     release_room,
    input logic                     inject_pending,
    input logic [63:0]              inject_bits
);

  localparam int unsigned LOG_ADDR_W = $clog2(MAX_WIDTH);
  localparam int unsigned LOG_CNT_W = LOG_ADDR_W + 1;
  localparam int unsigned WORD_CNT_W = $clog2(MAX_WIDTH / 2) + 1;

  function automatic logic [WORD_CNT_W-1:0] words_of(input logic [LOG_CNT_W-1:0] count);
    return WORD_CNT_W'((count + LOG_CNT_W'(1)) >> 1);
  endfunction

  // ===========================================================================
  // Original flatten
  // ===========================================================================
  // Outputs are compared with the mutant copy only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                row_ready;
  logic                                swap;
  logic                                active;
  logic [            1:0][LABEL_W-1:0] group_label;
  logic [            1:0]              table_re;
  logic [            1:0][LABEL_W-1:0] table_raddr;
  logic [            1:0]              table_we;
  logic [            1:0][LABEL_W-1:0] table_waddr;
  logic [            1:0][LABEL_W-1:0] table_wparent;
  logic [            1:0][ RANK_W-1:0] table_wrank;
  logic [            1:0]              flat_valid;
  logic [            1:0][LABEL_W-1:0] flat_winner;
  logic [            1:0][LABEL_W-1:0] flat_loser;
  logic [            1:0]              flat_poison;
  logic [            1:0]              release_valid;
  logic [            1:0][LABEL_W-1:0] release_label;
  logic                                inject_taken;
  logic                                log_corr;
  logic [ECC_EVENT_W-1:0]              log_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_eqt_flatten #(
      .GROUP_W(GROUP_W)
  ) u_original (
      .clk           (clk),
      .rst_n         (rst_n),
      .append_valid  (append_valid),
      .append_source (append_source),
      .append_target (append_target),
      .append_rank   (append_rank),
      .append_stored (append_stored),
      .row_done      (row_done),
      .row_ready     (row_ready),
      .swap          (swap),
      .active        (active),
      .group_label   (group_label),
      .merged_group  (merged_group),
      .written_group (written_group),
      .table_hold    (table_hold),
      .table_re      (table_re),
      .table_raddr   (table_raddr),
      .table_parent  (table_parent),
      .table_rank    (table_rank),
      .table_lost    (table_lost),
      .table_we      (table_we),
      .table_waddr   (table_waddr),
      .table_wparent (table_wparent),
      .table_wrank   (table_wrank),
      .flat_valid    (flat_valid),
      .flat_ready    (flat_ready),
      .flat_winner   (flat_winner),
      .flat_loser    (flat_loser),
      .flat_poison   (flat_poison),
      .release_valid (release_valid),
      .release_label (release_label),
      .release_room  (release_room),
      .inject_pending(inject_pending),
      .inject_bits   (inject_bits),
      .inject_taken  (inject_taken),
      .log_corr      (log_corr),
      .log_uncorr    (log_uncorr)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes in the first cycle. The labeler logs no merge between a
  // reset and the first swap of the logs, because the first row it sweeps
  // after a reset has no upper runs. The label and core testbenches check
  // this in every test.
  logic initial_cycle = 1'b1;
  logic started;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else if (swap) started <= 1'b1;
  end

  always_comb begin
    if (initial_cycle) assume (!rst_n);
    if (!started) assume (append_valid == '0);
  end

  // ===========================================================================
  // Mutant counts
  // ===========================================================================
  // The mutant differs from the original only in the row's merge count,
  // which is copied to the flatten count, the previous count and the counts
  // of the two release jobs. These five registers take the mutant's
  // assignments under the original's enables. The checks below hold at every
  // reader of them, so every other register of the mutant holds what the
  // original holds.
  logic [LOG_CNT_W-1:0] mutant_count_cur;
  logic [LOG_CNT_W-1:0] mutant_count_prev;
  logic [LOG_CNT_W-1:0] mutant_flat_count;
  logic [LOG_CNT_W-1:0] mutant_early_count;
  logic [LOG_CNT_W-1:0] mutant_late_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mutant_count_cur   <= '1;
      mutant_count_prev  <= '0;
      mutant_flat_count  <= '0;
      mutant_early_count <= '0;
      mutant_late_count  <= '0;
    end else begin
      mutant_count_cur <= mutant_count_cur + LOG_CNT_W'(u_original.append_count);
      if (u_original.start) begin
        mutant_flat_count <= mutant_count_cur;
        mutant_count_prev <= mutant_count_cur;
        mutant_count_cur  <= '0;
        mutant_late_count <= mutant_count_prev;
      end
      if (u_original.finish) mutant_early_count <= mutant_flat_count;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  // Log write address, words to flatten, the high half of the last word,
  // and the release counts
  logic [WORD_CNT_W-1:0] original_words;
  logic [WORD_CNT_W-1:0] mutant_words;
  logic                  original_high;
  logic                  mutant_high;

  assign original_words = words_of(u_original.flat_count);
  assign mutant_words   = words_of(mutant_flat_count);
  assign original_high  = (u_original.flat_left != original_words) || !u_original.flat_count[0];
  assign mutant_high    = (u_original.flat_left != mutant_words) || !mutant_flat_count[0];

  always_comb begin
    if (!initial_cycle) begin
      if (u_original.word_write) begin
        assert (mutant_count_cur[LOG_ADDR_W-1:1] == u_original.count_cur[LOG_ADDR_W-1:1]);
      end
      if (u_original.start) assert (words_of(mutant_count_cur) == words_of(u_original.count_cur));
      if (u_original.flat_issue) assert (mutant_high == original_high);
      if (u_original.release_start_early) begin
        assert (mutant_early_count == u_original.early_job.count);
      end
      if (u_original.release_start_late) assert (mutant_late_count == u_original.late_job.count);
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================
  // They make the proof inductive. Until the first swap the original's log
  // is empty and the mutant's count is all ones, and afterwards the counts
  // agree. A stale count elsewhere sits beside an empty flatten or a job
  // that will not run.
  always_comb begin
    if (!initial_cycle) begin
      if (!started) begin
        assert (u_original.count_cur == '0);
        assert (mutant_count_cur == '1);
        assert (!u_original.hold_valid);
        assert (!u_original.stored_cur);
        assert (!u_original.unstored_cur);
      end else begin
        assert (mutant_count_cur == u_original.count_cur);
      end
      if (mutant_count_prev != u_original.count_prev) assert (!u_original.stored_prev);
      if (mutant_flat_count != u_original.flat_count) begin
        assert (u_original.flat_left == '0);
        assert (!u_original.unstored_flat);
      end
      if (mutant_early_count != u_original.early_job.count) assert (!u_original.early_job.valid);
      if (mutant_late_count != u_original.late_job.count) assert (!u_original.late_job.valid);
    end
  end

  // The stale count reaches the flatten and both jobs, and a later row is
  // flattened and released
  always_comb begin
    if (!initial_cycle && rst_n) begin
      cover (u_original.finish && (mutant_flat_count != u_original.flat_count));
      cover (u_original.start && (mutant_late_count != u_original.late_job.count));
      cover (u_original.flat_issue && started);
      cover (u_original.release_start_late && (mutant_late_count == u_original.late_job.count));
    end
  end

  // ===========================================================================
  // Mutant copy
  // ===========================================================================
  // Bounded check of the real mutant against the original from one common
  // start state, with every output compared in every cycle
  if (COPY) begin : g_copy
    logic                                mutant_row_ready;
    logic                                mutant_swap;
    logic                                mutant_active;
    logic [            1:0][LABEL_W-1:0] mutant_group_label;
    logic [            1:0]              mutant_table_re;
    logic [            1:0][LABEL_W-1:0] mutant_table_raddr;
    logic [            1:0]              mutant_table_we;
    logic [            1:0][LABEL_W-1:0] mutant_table_waddr;
    logic [            1:0][LABEL_W-1:0] mutant_table_wparent;
    logic [            1:0][ RANK_W-1:0] mutant_table_wrank;
    logic [            1:0]              mutant_flat_valid;
    logic [            1:0][LABEL_W-1:0] mutant_flat_winner;
    logic [            1:0][LABEL_W-1:0] mutant_flat_loser;
    logic [            1:0]              mutant_flat_poison;
    logic [            1:0]              mutant_release_valid;
    logic [            1:0][LABEL_W-1:0] mutant_release_label;
    logic                                mutant_inject_taken;
    logic                                mutant_log_corr;
    logic [ECC_EVENT_W-1:0]              mutant_log_uncorr;

    usk_eqt_flatten_mutant #(
        .GROUP_W(GROUP_W)
    ) u_mutant (
        .clk           (clk),
        .rst_n         (rst_n),
        .append_valid  (append_valid),
        .append_source (append_source),
        .append_target (append_target),
        .append_rank   (append_rank),
        .append_stored (append_stored),
        .row_done      (row_done),
        .row_ready     (mutant_row_ready),
        .swap          (mutant_swap),
        .active        (mutant_active),
        .group_label   (mutant_group_label),
        .merged_group  (merged_group),
        .written_group (written_group),
        .table_hold    (table_hold),
        .table_re      (mutant_table_re),
        .table_raddr   (mutant_table_raddr),
        .table_parent  (table_parent),
        .table_rank    (table_rank),
        .table_lost    (table_lost),
        .table_we      (mutant_table_we),
        .table_waddr   (mutant_table_waddr),
        .table_wparent (mutant_table_wparent),
        .table_wrank   (mutant_table_wrank),
        .flat_valid    (mutant_flat_valid),
        .flat_ready    (flat_ready),
        .flat_winner   (mutant_flat_winner),
        .flat_loser    (mutant_flat_loser),
        .flat_poison   (mutant_flat_poison),
        .release_valid (mutant_release_valid),
        .release_label (mutant_release_label),
        .release_room  (release_room),
        .inject_pending(inject_pending),
        .inject_bits   (inject_bits),
        .inject_taken  (mutant_inject_taken),
        .log_corr      (mutant_log_corr),
        .log_uncorr    (mutant_log_uncorr)
    );

    always_comb begin
      if (!initial_cycle) begin
        assert (mutant_row_ready == row_ready);
        assert (mutant_swap == swap);
        assert (mutant_active == active);
        assert (mutant_group_label == group_label);
        assert (mutant_table_re == table_re);
        assert (mutant_table_raddr == table_raddr);
        assert (mutant_table_we == table_we);
        assert (mutant_table_waddr == table_waddr);
        assert (mutant_table_wparent == table_wparent);
        assert (mutant_table_wrank == table_wrank);
        assert (mutant_flat_valid == flat_valid);
        assert (mutant_flat_winner == flat_winner);
        assert (mutant_flat_loser == flat_loser);
        assert (mutant_flat_poison == flat_poison);
        assert (mutant_release_valid == release_valid);
        assert (mutant_release_label == release_label);
        assert (mutant_inject_taken == inject_taken);
        assert (mutant_log_corr == log_corr);
        assert (mutant_log_uncorr == log_uncorr);
      end
    end
  end

endmodule
