// =============================================================================
// usk_labeler.sv : connected-component labeler over the run stream
// =============================================================================

module usk_labeler
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          usk_run_if.dst    runs,
          usk_featop_if.src featop,
          usk_eqt_if.lab    eqt,
          usk_err_if.src    err,
          usk_slot_if.user  slots
);

  // ===========================================================================
  // Input events and tallies
  // ===========================================================================
  logic           event_valid;
  logic           event_ready;
  usk_lab_event_t event_data;
  logic           tally_valid;
  logic           tally_ready;
  usk_lab_tally_t tally_data;
  logic           row_release;
  logic           input_stalled;

  usk_label_input u_input (
      .clk        (clk),
      .rst_n      (rst_n),
      .runs       (runs),
      .event_valid(event_valid),
      .event_ready(event_ready),
      .event_data (event_data),
      .tally_valid(tally_valid),
      .tally_ready(tally_ready),
      .tally_data (tally_data),
      .row_release(row_release),
      .stalled    (input_stalled)
  );

  // ===========================================================================
  // Run lists and upper-run prefetch
  // ===========================================================================
  logic                           parity;
  logic                           upper_start;
  logic           [  RUN_IDX_W:0] upper_count;
  logic                           upper_valid;
  logic                           upper_ready;
  usk_lab_upper_t                 upper_data;
  logic                           run_we;
  logic           [RUN_IDX_W-1:0] run_index;
  usk_lab_run_t                   run_entry;

  usk_label_upper u_upper (
      .clk        (clk),
      .rst_n      (rst_n),
      .run_we     (run_we),
      .run_index  (run_index),
      .run_entry  (run_entry),
      .parity     (parity),
      .row_start  (upper_start),
      .row_count  (upper_count),
      .root_req   (eqt.root_req),
      .root_label (eqt.root_label),
      .root_merged(eqt.root_merged),
      .root_parent(eqt.root_parent),
      .root_rank  (eqt.root_rank),
      .root_poison(eqt.root_poison),
      .root_wait  (eqt.root_wait),
      .root_busy  (eqt.root_busy),
      .upper_valid(upper_valid),
      .upper_ready(upper_ready),
      .upper_data (upper_data)
  );

  // ===========================================================================
  // Sweep
  // ===========================================================================
  usk_label_sweep u_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_valid (event_valid),
      .event_ready (event_ready),
      .event_data  (event_data),
      .tally_valid (tally_valid),
      .tally_ready (tally_ready),
      .tally_data  (tally_data),
      .row_release (row_release),
      .parity      (parity),
      .upper_start (upper_start),
      .upper_count (upper_count),
      .upper_valid (upper_valid),
      .upper_ready (upper_ready),
      .upper_data  (upper_data),
      .run_we      (run_we),
      .run_index   (run_index),
      .run_entry   (run_entry),
      .link_req    (eqt.link_req),
      .link_label  (eqt.link_label),
      .link_merged (eqt.link_merged),
      .link_parent (eqt.link_parent),
      .link_rank   (eqt.link_rank),
      .link_poison (eqt.link_poison),
      .merge_valid (eqt.merge_valid),
      .merge_source(eqt.merge_source),
      .merge_target(eqt.merge_target),
      .merge_rank  (eqt.merge_rank),
      .merge_stored(eqt.merge_stored),
      .row_done    (eqt.row_done),
      .row_ready   (eqt.row_ready),
      .flat_active (eqt.flat_active),
      .flat_valid  (eqt.flat_valid),
      .flat_ready  (eqt.flat_ready),
      .flat_winner (eqt.flat_winner),
      .flat_loser  (eqt.flat_loser),
      .flat_poison (eqt.flat_poison),
      .alloc_valid (eqt.alloc_valid),
      .alloc_label (eqt.alloc_label),
      .alloc_take  (eqt.alloc_take),
      .ecc_double  (eqt.ecc_double),
      .featop_valid(featop.valid),
      .featop_ready(featop.ready),
      .featop_data (featop.data),
      .slot_info   (slots.info),
      .err_valid   (err.valid),
      .err_data    (err.err)
  );

  // ===========================================================================
  // Throughput counters
  // ===========================================================================
  // Read by testbenches: input stall cycles and rows swept since reset
  logic [31:0] stall_cycles;
  logic [31:0] rows_swept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_cycles <= '0;
      rows_swept   <= '0;
    end else begin
      if (input_stalled) stall_cycles <= stall_cycles + 32'd1;
      if (row_release) rows_swept <= rows_swept + 32'd1;
    end
  end

endmodule
