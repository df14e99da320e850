// =============================================================================
// usk_ingress.sv : camera inputs, frame checks and elastic buffer
// =============================================================================

module usk_ingress
  import usk_pkg::*;
  import usk_ingress_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                 [CAMERAS-1:0]             cam_tvalid,
    output logic                 [CAMERAS-1:0]             cam_tready,
    input  logic                 [CAMERAS-1:0][AXIS_W-1:0] cam_tdata,
    input  logic                 [CAMERAS-1:0]             cam_tuser,
    input  logic                 [CAMERAS-1:0]             cam_tlast,
    input  usk_cam_cfg_t         [CAMERAS-1:0]             cam_cfg,
           usk_commit_if.ingress                           commit,
           usk_slot_if.user                                slots,
           usk_beat_if.src                                 out,
           usk_err_if.src                                  err,
    output logic                 [CAMERAS-1:0]             frame_start,
    output logic                 [CAMERAS-1:0]             frame_trunc
);

  // ===========================================================================
  // Camera ports
  // ===========================================================================
  logic          [CAMERAS-1:0] head_valid;
  usk_cam_beat_t [CAMERAS-1:0] head;
  logic          [CAMERAS-1:0] head_pop;
  logic          [CAMERAS-1:0] granted;
  logic          [CAMERAS-1:0] mode_valid;
  usk_drop_e                   mode;
  logic          [CAMERAS-1:0] no_sof;
  logic          [CAMERAS-1:0] extra;

  for (genvar c = 0; c < CAMERAS; c++) begin : g_port
    usk_ingress_port u_port (
        .clk       (clk),
        .rst_n     (rst_n),
        .enable    (cam_cfg[c].enable),
        .tvalid    (cam_tvalid[c]),
        .tready    (cam_tready[c]),
        .tdata     (cam_tdata[c]),
        .tuser     (cam_tuser[c]),
        .tlast     (cam_tlast[c]),
        .granted   (granted[c]),
        .head_valid(head_valid[c]),
        .head      (head[c]),
        .head_pop  (head_pop[c]),
        .mode_valid(mode_valid[c]),
        .mode      (mode),
        .err_no_sof(no_sof[c]),
        .err_extra (extra[c])
    );
  end

  // ===========================================================================
  // Frame checks
  // ===========================================================================
  logic                                check_valid;
  logic                                check_ready;
  usk_ebeat_t                          check_beat;
  logic                                event_valid;
  usk_err_t                            event_data;
  logic       [CAMERAS-1:0][SEQ_W-1:0] cam_seq;

  usk_ingress_frame u_frame (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_valid (head_valid),
      .head       (head),
      .head_pop   (head_pop),
      .granted    (granted),
      .mode_valid (mode_valid),
      .mode       (mode),
      .commit     (commit),
      .slots      (slots),
      .beat_valid (check_valid),
      .beat_ready (check_ready),
      .beat       (check_beat),
      .event_valid(event_valid),
      .event_data (event_data),
      .cam_seq    (cam_seq),
      .frame_start(frame_start),
      .frame_trunc(frame_trunc)
  );

  // ===========================================================================
  // Elastic buffer
  // ===========================================================================
  localparam int unsigned ELASTIC_COUNT_W = $clog2(ELASTIC_DEPTH + 1);

  logic                             elastic_valid;
  logic                             elastic_ready;
  usk_ebeat_t                       elastic_beat;
  logic       [ELASTIC_COUNT_W-1:0] elastic_count;
  // in_ready equals the fill-level test from the first push on
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             elastic_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The fill level keeps the buffer's pop path out of the camera TREADY path
  assign check_ready = (elastic_count != ELASTIC_COUNT_W'(ELASTIC_DEPTH));

  usk_fifo #(
      .WIDTH($bits(usk_ebeat_t)),
      .DEPTH(ELASTIC_DEPTH)
  ) u_elastic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_valid),
      .in_ready (elastic_in_ready),
      .in_data  (check_beat),
      .out_valid(elastic_valid),
      .out_ready(elastic_ready),
      .out_data (elastic_beat),
      .count    (elastic_count)
  );

  // ===========================================================================
  // Row sequencer and output register
  // ===========================================================================
  logic      seq_valid;
  logic      seq_ready;
  usk_beat_t seq_beat;

  usk_ingress_inject u_inject (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (elastic_valid),
      .in_ready (elastic_ready),
      .in_beat  (elastic_beat),
      .slots    (slots),
      .out_valid(seq_valid),
      .out_ready(seq_ready),
      .out_beat (seq_beat)
  );

  usk_skid #(
      .WIDTH($bits(usk_beat_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_valid),
      .in_ready (seq_ready),
      .in_data  (seq_beat),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (out.data)
  );

  // ===========================================================================
  // Error events
  // ===========================================================================
  usk_ingress_errq u_errq (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_valid(event_valid),
      .event_data (event_data),
      .no_sof     (no_sof),
      .extra      (extra),
      .cam_seq    (cam_seq),
      .err        (err)
  );

endmodule
