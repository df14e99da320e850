// =============================================================================
// usk_feat_fv.sv : proof harness for feature store and completion
// =============================================================================

module usk_feat_fv
  import usk_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     op_valid,
    input usk_featop_t              op,
    input logic                     rec_ready,
    input logic                     run_ready,
    input logic                     link_ready,
    input logic                     limg_done_ready,
    input logic                     free_ready,
    input logic        [SLOT_W-1:0] watch
);

  // Reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // The area sum is stated for one slot, chosen freely and then held
  logic [SLOT_W-1:0] watch_q;

  always_ff @(posedge clk) watch_q <= watch;

  always_comb begin
    if (!initial_cycle) assume (watch == watch_q);
  end

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  usk_featop_if featop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_done_if done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_free_if free (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_limg_if limg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign featop.valid    = op_valid;
  assign featop.data     = op;
  assign rec.ready       = rec_ready;
  assign free.ready      = free_ready;

  // The label image unit takes runs, links and remap entries when it likes
  assign limg.run_ready  = run_ready;
  assign limg.link_ready = link_ready;
  assign limg.done_ready = limg_done_ready;

  // Every slot busy with an unfiltered context
  always_comb begin
    slots.info = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slots.info[s].busy       = 1'b1;
      slots.info[s].tag.slot   = SLOT_W'(s);
      slots.info[s].ctx.width  = DIM_W'(MAX_WIDTH);
      slots.info[s].ctx.height = HEIGHT_W'(MAX_HEIGHT);
    end
  end

  // ===========================================================================
  // Operation source
  // ===========================================================================
  // Any stream that keeps the rules that the labeling proof shows the
  // labeler keeps. The completion must offer only closed labels in turn.
  logic                          take;
  logic [LABELS-1:0]             rules_open;
  logic [LABELS-1:0][SLOT_W-1:0] rules_frame;
  logic [LABELS-1:0]             rules_closed;

  assign take = featop.valid && featop.ready;

  usk_feat_rules #(
      .CHECK("assume")
  ) u_rules (
      .clk         (clk),
      .rst_n       (rst_n),
      .featop_valid(featop.valid),
      .featop_ready(featop.ready),
      .featop_data (featop.data),
      .free_valid  (free.valid),
      .free_ready  (free.ready),
      .free_label  (free.label),
      .open        (rules_open),
      .frame       (rules_frame),
      .closed      (rules_closed)
  );

  // A slot is taken again only after the frame-end record of its last frame
  // has left the queue, as the DMA releases it.
  logic [SLOTS-1:0] end_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending <= '0;
    end else begin
      if (take && op.frame_end_valid) end_pending[op.frame_end.slot] <= 1'b1;
      if (rec.valid && rec.ready && rec.data.kind == ENTRY_FRAME_END) begin
        end_pending[rec.data.slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (op_valid) begin
      for (int i = 0; i < FEAT_ADD_LANES; i++) begin
        if (op.add_valid[i] && op.add[i].fresh) assume (!end_pending[op.add[i].slot]);
      end
      if (op.frame_end_valid) assume (!end_pending[op.frame_end.slot]);
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  logic ecc_corr;
  logic ecc_uncorr;
  logic hist_ready;

  usk_feature_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .featop    (featop),
      .done      (done),
      .slots     (slots),
      .limg      (limg),
      .inject    ('0),
      .ecc_corr  (ecc_corr),
      .ecc_uncorr(ecc_uncorr)
  );

  usk_completion u_completion (
      .clk       (clk),
      .rst_n     (rst_n),
      .ecc_corr  ('0),
      .ecc_uncorr('0),
      .done      (done),
      .slots     (slots),
      .rec       (rec),
      .free      (free),
      .limg      (limg),
      .err       (err),
      .hist_valid(1'b0),
      .hist_ready(hist_ready),
      .hist_entry('0)
  );

  usk_feat_prop u_prop (
      .clk         (clk),
      .rst_n       (rst_n),
      .featop_take (take),
      .featop_data (op),
      .done_take   (done.valid & {DONE_LANES{done.ready}}),
      .done_data   (done.data),
      .rec_take    (rec.valid && rec.ready),
      .rec_data    (rec.data),
      .free_take   (free.valid & {DONE_LANES{free.ready}}),
      .free_label  (free.label),
      .end_pending (end_pending),
      .watch       (watch),
      .rules_open  (rules_open),
      .rules_frame (rules_frame),
      .rules_closed(rules_closed)
  );

endmodule
