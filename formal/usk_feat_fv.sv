// =============================================================================
// usk_feat_fv.sv : proof harness for feature store and completion
// =============================================================================

module usk_feat_fv
  import usk_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        op_valid,
    input usk_featop_t op,
    input logic        rec_ready,
    input logic        run_ready,
    input logic        link_ready,
    input logic        limg_done_ready
);

  // Reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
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

  assign featop.valid = op_valid;
  assign featop.data  = op;
  assign rec.ready    = rec_ready;
  assign free.ready   = 1'b1;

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
  // The labeler's rules: a fresh add takes a free label for the current
  // frame, later adds, merges and closes name open labels of that frame, and
  // a frame ends once none is open. A closed label comes back when the
  // completion frees it, a merged one at the next frame end.
  logic [LABELS-1:0] open;
  logic [LABELS-1:0] held;
  logic [LABELS-1:0] parked;
  logic [SLOT_W-1:0] slot;
  logic              take;
  logic [LABELS-1:0] open_added;
  logic [LABELS-1:0] open_merged;
  logic [LABELS-1:0] open_closed;
  logic [LABELS-1:0] fresh_mask;
  logic [LABELS-1:0] merged_mask;
  logic [LABELS-1:0] closed_mask;

  assign take = featop.valid && featop.ready;

  always_comb begin
    fresh_mask  = '0;
    merged_mask = '0;
    closed_mask = '0;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (op.add_valid[i] && op.add[i].fresh) fresh_mask[op.add[i].label] = 1'b1;
    end
    for (int i = 0; i < FEAT_MERGE_LANES; i++) begin
      if (op.merge_valid[i]) merged_mask[op.merge[i].loser] = 1'b1;
    end
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
      if (op.close_valid[i]) closed_mask[op.close[i].label] = 1'b1;
    end
    open_added  = open | fresh_mask;
    open_merged = open_added & ~merged_mask;
    open_closed = open_merged & ~closed_mask;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open   <= '0;
      held   <= '0;
      parked <= '0;
      slot   <= '0;
    end else begin
      if (take) begin
        open   <= open_closed;
        held   <= held | fresh_mask;
        parked <= parked | merged_mask;
        if (op.frame_end_valid) begin
          slot   <= slot + 1'b1;
          held   <= (held | fresh_mask) & ~(parked | merged_mask);
          parked <= '0;
        end
      end
      if (free.valid && free.ready) held[free.label] <= 1'b0;
    end
  end

  for (genvar i = 0; i < FEAT_ADD_LANES; i++) begin : g_add
    always_comb begin
      if (op_valid && op.add_valid[i]) begin
        assume (op.add[i].label != NO_LABEL);
        assume (op.add[i].slot == slot && !op.add[i].poison);
        assume (op.add[i].x_start <= op.add[i].x_end);
        assume (op.add[i].area <= RUN_AREA_W'(16));
        if (op.add[i].fresh)
          assume (!held[op.add[i].label]);
          else assume (open_added[op.add[i].label]);
      end
    end
    for (genvar j = 0; j < i; j++) begin : g_pair
      always_comb begin
        if (op_valid && op.add_valid[i] && op.add_valid[j] && op.add[i].fresh) begin
          assume (op.add[j].label != op.add[i].label);
        end
      end
    end
  end

  for (genvar i = 0; i < FEAT_MERGE_LANES; i++) begin : g_merge
    always_comb begin
      if (op_valid && op.merge_valid[i]) begin
        assume (open_added[op.merge[i].winner] && open_added[op.merge[i].loser]);
        assume (op.merge[i].winner != op.merge[i].loser && !op.merge[i].poison);
      end
    end
  end

  always_comb begin
    if (op_valid && op.merge_valid[0] && op.merge_valid[1]) begin
      assume (op.merge[1].winner != op.merge[0].loser && op.merge[1].loser != op.merge[0].loser);
    end
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
      if (op_valid && op.close_valid[i]) begin
        assume (open_merged[op.close[i].label] && op.close[i].slot == slot);
      end
    end
    if (op_valid && op.close_valid[0] && op.close_valid[1]) begin
      assume (op.close[0].label != op.close[1].label);
    end
    if (op_valid && op.frame_end_valid) begin
      assume (open_closed == '0 && op.frame_end.slot == slot);
      assume (op.frame_end.unlabeled <= AREA_W'(16));
    end
  end

  // A slot is taken again only after the frame-end record of its last frame
  // has left the queue, as the DMA releases it.
  logic [SLOTS-1:0] end_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending <= '0;
    end else begin
      if (take && op.frame_end_valid) end_pending[slot] <= 1'b1;
      if (rec.valid && rec.ready && rec.data.kind == ENTRY_FRAME_END) begin
        end_pending[rec.data.slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (op_valid) assume (!end_pending[slot]);
  end

  // Valid stays up until taken, and the operation with it
  logic        op_held;
  usk_featop_t op_prev;

  always_ff @(posedge clk) begin
    op_held <= rst_n && op_valid && !featop.ready;
    op_prev <= op;
  end

  always_comb begin
    if (rst_n && op_held) assume (op_valid && op == op_prev);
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
      .clk        (clk),
      .rst_n      (rst_n),
      .featop_take(take),
      .featop_data(op),
      .done_take  (done.valid && done.ready),
      .done_data  (done.data),
      .rec_take   (rec.valid && rec.ready),
      .rec_data   (rec.data),
      .free_take  (free.valid && free.ready),
      .free_label (free.label)
  );

endmodule
