// =============================================================================
// usk_labeler.sv : connected-component labeler over the run stream
// =============================================================================

module usk_labeler
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           usk_run_if.dst                     runs,
           usk_featop_if.src                  featop,
           usk_eqt_if.lab                     eqt,
           usk_err_if.src                     err,
           usk_slot_if.user                   slots,
    // Errors that the error queue had no room for
    output logic             [ECC_LOST_W-1:0] err_lost
);

  // ===========================================================================
  // Input events and tallies
  // ===========================================================================
  logic           [LAB_LANES-1:0]                     event_valid;
  logic           [          1:0]                     event_take;
  usk_lab_event_t [LAB_LANES-1:0]                     event_data;
  logic           [          5:0][    COL_W-1:0]      event_ahead_start;
  logic           [          5:0][    COL_W-1:0]      event_ahead_end;
  logic           [          3:0][LAB_LANES-1:0][5:0] event_ahead_pick;
  logic           [LAB_LANES-1:0]                     tally_valid;
  logic           [          1:0]                     tally_take;
  usk_lab_tally_t [LAB_LANES-1:0]                     tally_data;
  logic                                               tally_empty;
  logic                                               row_release;
  logic                                               input_stalled;

  usk_label_input u_input (
      .clk        (clk),
      .rst_n      (rst_n),
      .runs       (runs),
      .event_valid(event_valid),
      .event_take (event_take),
      .event_data (event_data),
      .ahead_start(event_ahead_start),
      .ahead_end  (event_ahead_end),
      .ahead_pick (event_ahead_pick),
      .tally_valid(tally_valid),
      .tally_take (tally_take),
      .tally_data (tally_data),
      .tally_empty(tally_empty),
      .row_release(row_release),
      .stalled    (input_stalled)
  );

  // ===========================================================================
  // Run lists and upper-run prefetch
  // ===========================================================================
  logic                                            parity;
  logic                                            upper_start;
  logic           [    RUN_IDX_W:0]                upper_count;
  logic           [  LAB_LANES-1:0]                upper_valid;
  logic           [            1:0]                upper_take;
  usk_lab_upper_t [  LAB_LANES-1:0]                upper_data;
  logic           [  LAB_LANES-1:0]                run_we;
  logic           [  LAB_LANES-1:0][RUN_IDX_W-1:0] run_index;
  usk_lab_run_t   [  LAB_LANES-1:0]                run_entry;
  logic                                            last_hold;
  logic           [ECC_EVENT_W-1:0]                mark_uncorr;

  usk_label_upper u_upper (
      .clk            (clk),
      .rst_n          (rst_n),
      .run_we         (run_we),
      .run_index      (run_index),
      .run_entry      (run_entry),
      .parity         (parity),
      .row_start      (upper_start),
      .row_count      (upper_count),
      .root_req       (eqt.root_req),
      .root_label     (eqt.root_label),
      .root_merged    (eqt.root_merged),
      .root_parent    (eqt.root_parent),
      .root_rank      (eqt.root_rank),
      .root_poison    (eqt.root_poison),
      .root_wait      (eqt.root_wait),
      .upper_valid    (upper_valid),
      .upper_take     (upper_take),
      .upper_data     (upper_data),
      .last_hold      (last_hold),
      .inject         (eqt.inject),
      .last_ecc_corr  (eqt.mark_corr),
      .last_ecc_uncorr(mark_uncorr)
  );

  assign eqt.mark_uncorr = (mark_uncorr != '0);

  // ===========================================================================
  // Upper-run window
  // ===========================================================================
  logic            [2:0]              slot_valid;
  usk_lab_upper_t  [2:0]              slot_info;
  usk_lab_star_t   [2:0]              slot_star;
  logic            [2:0][LABEL_W-1:0] slot_held;
  logic            [4:0][  COL_W-1:0] slot_ahead_start;
  logic            [4:0][  COL_W-1:0] slot_ahead_end;
  logic            [1:0]              pass_count;
  usk_lab_merges_t                    decision;
  usk_lab_merges_t                    merge_q;
  logic                               sweeping;

  usk_label_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .upper_valid(upper_valid),
      .upper_take (upper_take),
      .upper_data (upper_data),
      .load_enable(sweeping),
      .link_req   (eqt.link_req),
      .link_label (eqt.link_label),
      .link_merged(eqt.link_merged),
      .link_parent(eqt.link_parent),
      .link_rank  (eqt.link_rank),
      .link_poison(eqt.link_poison),
      .decision   (decision),
      .merge_q    (merge_q),
      .pass_count (pass_count),
      .slot_valid (slot_valid),
      .slot_info  (slot_info),
      .slot_star  (slot_star),
      .slot_held  (slot_held),
      .ahead_start(slot_ahead_start),
      .ahead_end  (slot_ahead_end)
  );

  // ===========================================================================
  // Sweep
  // ===========================================================================
  // The table's hold is registered once more here, which keeps its wire off
  // the merge decision, and its queues leave room for the merges decided
  // meanwhile. The rightmost-run table's hold also stops the sweep, because
  // every finished run writes that table.
  logic merge_hold;
  logic table_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_hold <= 1'b0;
    end else begin
      table_hold <= eqt.merge_hold;
    end
  end

  assign merge_hold = table_hold || last_hold;

  logic                                       go;
  logic                                       retire_empty;
  logic                                       end_pending;
  logic                                       retiring;
  logic                                       row_swapped;
  logic                                       ending;
  logic                                       cur_first;
  logic                                       cur_flush;
  logic           [    ROW_W-1:0]             cur_row;
  logic           [   SLOT_W-1:0]             cur_slot;
  logic           [    ROW_W-1:0]             up_row;
  logic           [   SLOT_W-1:0]             up_slot;
  logic                                       row_begin;
  logic           [          2:0]             touch_mark;
  usk_lab_piece_t [LAB_LANES-1:0]             piece;
  // Ranks of the linked roots, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [LAB_LANES-1:0][RANK_W-1:0] source_rank;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_label_sweep u_sweep (
      .clk              (clk),
      .rst_n            (rst_n),
      .event_valid      (event_valid),
      .event_take       (event_take),
      .event_data       (event_data),
      .event_ahead_start(event_ahead_start),
      .event_ahead_end  (event_ahead_end),
      .event_ahead_pick (event_ahead_pick),
      .row_release      (row_release),
      .slot_valid       (slot_valid),
      .slot_info        (slot_info),
      .slot_star        (slot_star),
      .slot_held        (slot_held),
      .slot_ahead_start (slot_ahead_start),
      .slot_ahead_end   (slot_ahead_end),
      .pass_count       (pass_count),
      .decision         (decision),
      .merge_q          (merge_q),
      .parity           (parity),
      .upper_start      (upper_start),
      .upper_count      (upper_count),
      .run_we           (run_we),
      .run_index        (run_index),
      .run_entry        (run_entry),
      .merge_stored     (eqt.merge_stored),
      .row_done         (eqt.row_done),
      .row_ready        (eqt.row_ready),
      .alloc_count      (eqt.alloc_count),
      .alloc_label      (eqt.alloc_label),
      .alloc_dry        (eqt.alloc_dry),
      .alloc_take       (eqt.alloc_take),
      .merge_hold       (merge_hold),
      .go               (go),
      .retire_empty     (retire_empty),
      .end_pending      (end_pending),
      .sweeping         (sweeping),
      .retiring         (retiring),
      .row_swapped      (row_swapped),
      .ending           (ending),
      .cur_first        (cur_first),
      .cur_flush        (cur_flush),
      .cur_row          (cur_row),
      .cur_slot         (cur_slot),
      .up_row           (up_row),
      .up_slot          (up_slot),
      .row_begin        (row_begin),
      .touch_mark       (touch_mark),
      .piece_out        (piece),
      .source_rank      (source_rank)
  );

  for (genvar lane = 0; lane < LAB_LANES; lane++) begin : g_merge
    assign eqt.merge_valid[lane]  = merge_q[lane].valid;
    assign eqt.merge_source[lane] = merge_q[lane].source;
    assign eqt.merge_target[lane] = merge_q[lane].target;
    assign eqt.merge_rank[lane]   = merge_q[lane].rank;
  end

  // ===========================================================================
  // Retirement of upper runs
  // ===========================================================================
  logic            [LAB_LANES-1:0]              add_valid;
  usk_lab_retire_t [LAB_LANES-1:0]              add_run;
  usk_lab_tally_t  [LAB_LANES-1:0]              add_tally;
  logic            [LAB_LANES-1:0]              close_valid;
  logic            [LAB_LANES-1:0][LABEL_W-1:0] close_label;
  usk_lab_tally_t  [LAB_LANES-1:0]              close_carry;
  logic            [          1:0]              watch_full;

  usk_label_retire u_retire (
      .clk         (clk),
      .rst_n       (rst_n),
      .go          (go),
      .row_begin   (row_begin),
      .retiring    (retiring),
      .cur_first   (cur_first),
      .cur_flush   (cur_flush),
      .flat_active (eqt.flat_active),
      .flat_started(row_swapped),
      .pass_count  (pass_count),
      .slot_info   (slot_info),
      .touch_mark  (touch_mark),
      .tally_valid (tally_valid),
      .tally_take  (tally_take),
      .tally_data  (tally_data),
      .tally_empty (tally_empty),
      .add_valid   (add_valid),
      .add_run     (add_run),
      .add_tally   (add_tally),
      .close_valid (close_valid),
      .close_label (close_label),
      .close_carry (close_carry),
      .watch_full  (watch_full),
      .empty       (retire_empty)
  );

  // ===========================================================================
  // Feature operations, frame ends and errors
  // ===========================================================================
  logic [MEMS-1:0][ECC_EVENT_W-1:0] ecc_double;
  logic                             flat_wait;
  logic                             flat_ready;

  // The flatten of the row just swept may start while the row's upper runs
  // still retire. Its merges wait for them, because a tally names its upper
  // run's root as of the row before and must reach the store before a merge
  // of the new row moves that root.
  assign flat_wait      = retiring && row_swapped;
  assign eqt.flat_ready = flat_ready && !flat_wait;

  // Scan progress of the events taken this cycle, whose pieces leave the
  // sweep in the same cycle or earlier
  logic             scan_valid;
  logic [COL_W-1:0] scan_col;
  logic             scan_row_end;

  always_comb begin
    scan_valid   = 1'b0;
    scan_col     = event_data[0].scan_col;
    scan_row_end = event_data[0].row_end;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      if (event_take > 2'(lane) && event_data[lane].has_marker) begin
        scan_valid   = 1'b1;
        scan_col     = event_data[lane].scan_col;
        scan_row_end = event_data[lane].row_end;
      end
    end
  end

  always_comb begin
    ecc_double           = eqt.ecc_double;
    ecc_double[MEM_MARK] = mark_uncorr;
  end

  usk_label_ops u_ops (
      .clk         (clk),
      .rst_n       (rst_n),
      .piece_in    (piece),
      .cur_row     (cur_row),
      .cur_slot    (cur_slot),
      .cur_flush   (cur_flush),
      .scan_valid  (scan_valid),
      .scan_col    (scan_col),
      .scan_row_end(scan_row_end),
      .add_valid   (add_valid),
      .add_run     (add_run),
      .add_tally   (add_tally),
      .close_valid (close_valid),
      .close_label (close_label),
      .close_carry (close_carry),
      .up_row      (up_row),
      .up_slot     (up_slot),
      .flat_valid  (eqt.flat_valid & {LAB_LANES{!flat_wait}}),
      .flat_ready  (flat_ready),
      .flat_winner (eqt.flat_winner),
      .flat_loser  (eqt.flat_loser),
      .flat_poison (eqt.flat_poison),
      .row_begin   (row_begin),
      .row_event   (event_data[0]),
      .ending      (ending),
      .end_pending (end_pending),
      .go          (go),
      .featop_valid(featop.valid),
      .featop_ready(featop.ready),
      .featop_data (featop.data),
      .slot_info   (slots.info),
      .ecc_double  (ecc_double),
      .watch_full  (watch_full),
      .err_valid   (err.valid),
      .err_data    (err.err),
      .err_lost    (err_lost)
  );

  // ===========================================================================
  // Throughput counters
  // ===========================================================================
  // Read by testbenches: input stall cycles, sweep cycles held for full
  // table queues and rows swept since reset
  logic [31:0] stall_cycles;
  logic [31:0] merge_hold_cycles;
  logic [31:0] rows_swept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_cycles      <= '0;
      merge_hold_cycles <= '0;
      rows_swept        <= '0;
    end else begin
      if (input_stalled) stall_cycles <= stall_cycles + 32'd1;
      if (sweeping && merge_hold) merge_hold_cycles <= merge_hold_cycles + 32'd1;
      if (row_release) rows_swept <= rows_swept + 32'd1;
    end
  end

endmodule
