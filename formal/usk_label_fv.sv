// =============================================================================
// usk_label_fv.sv : proof harness for the labeler and equivalence table
// =============================================================================

module usk_label_fv
  import usk_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               beat_valid,
    input logic [     LANES-1:0]              beat_fg,
    input logic [     DIM_W-1:0]              width,
    input logic [  HEIGHT_W-1:0]              height,
    input logic                               featop_ready,
    input logic [DONE_LANES-1:0]              free_valid,
    input logic [DONE_LANES-1:0][LABEL_W-1:0] free_label
);

  // Reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // ===========================================================================
  // Frame size
  // ===========================================================================
  // One width and height for every frame, fixed after reset
  logic [   DIM_W-1:0] width_held;
  logic [HEIGHT_W-1:0] height_held;

  always_ff @(posedge clk) begin
    width_held  <= width;
    height_held <= height;
  end

  always_comb begin
    assume (width != '0 && width <= DIM_W'(MAX_WIDTH));
    assume (height != '0 && height <= HEIGHT_W'(MAX_HEIGHT));
    if (!initial_cycle) assume (width == width_held && height == height_held);
  end

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  usk_beat_if beats (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_run_if runs (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_eqt_if eqt (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_featop_if featop (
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
  usk_err_if err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign featop.ready = featop_ready;

  // Every slot busy with an unfiltered context of the frame size
  always_comb begin
    slots.info = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slots.info[s].busy       = 1'b1;
      slots.info[s].tag.slot   = SLOT_W'(s);
      slots.info[s].ctx.width  = width;
      slots.info[s].ctx.height = height;
    end
  end

  // ===========================================================================
  // Beat source
  // ===========================================================================
  // Frames follow one another, each with its flush rows behind it, and take
  // the slots in turn. Foreground is free.
  logic [BEAT_W-1:0] beat;
  logic [ ROW_W+1:0] row;
  logic [SLOT_W-1:0] slot;
  logic [  BEAT_W:0] beats_per_row;
  logic              last_beat;
  logic              last_row_of_frame;
  logic              flush_row;
  logic              row_wrap;

  assign beats_per_row     = (BEAT_W + 1)'((width + DIM_W'(LANES - 1)) >> LANE_W);
  assign last_beat         = (BEAT_W + 1)'(beat) == beats_per_row - 1'b1;
  assign flush_row         = row >= (ROW_W + 2)'(height);
  assign last_row_of_frame = row == (ROW_W + 2)'(height) - 1'b1;
  assign row_wrap          = row == (ROW_W + 2)'(height) + (ROW_W + 2)'(FLUSH_ROWS) - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
      row  <= '0;
      slot <= '0;
    end else if (beats.valid && beats.ready) begin
      beat <= last_beat ? '0 : beat + 1'b1;
      if (last_beat) begin
        row <= row_wrap ? '0 : row + 1'b1;
        if (row_wrap) slot <= slot + 1'b1;
      end
    end
  end

  always_comb begin
    beats.valid           = beat_valid;
    beats.data            = '0;
    beats.data.beat       = beat;
    beats.data.row        = ROW_W'(row);
    beats.data.slot       = slot;
    beats.data.first_beat = beat == '0;
    beats.data.last_beat  = last_beat;
    beats.data.first_row  = row == '0;
    beats.data.last_row   = last_row_of_frame;
    beats.data.flush      = flush_row;
    for (int lane = 0; lane < LANES; lane++) begin
      beats.data.in_frame[lane] = (DIM_W'(beat) << LANE_W) + DIM_W'(lane) < width;
      beats.data.fg[lane]       = beat_fg[lane];
    end
  end

`ifdef USK_FV_REACH
  // One fixed stimulus for the reach task: frames of 4 x 2 pixels whose
  // second row joins the two runs of the first, with no backpressure
  always_comb begin
    assume (width == DIM_W'(4) && height == HEIGHT_W'(2));
    assume (beat_valid && featop_ready);
    assume (beat_fg == (row == '0 ? LANES'(4'b0101) : row == 1 ? LANES'(4'b0010) : '0));
  end
`endif

`ifdef USK_FV_FRAME_4X2
  // Frame tasks: frames of 4 x 2 pixels with any foreground and a beat
  // offered in every cycle, while the store and the free stand-in stay free
  always_comb begin
    assume (width == DIM_W'(4) && height == HEIGHT_W'(2));
    assume (beat_valid);
  end
`endif

  // Valid stays up until taken, and the foreground with it
  logic             beat_held;
  logic [LANES-1:0] fg_prev;

  always_ff @(posedge clk) begin
    beat_held <= rst_n && beat_valid && !beats.ready;
    fg_prev   <= beat_fg;
  end

  always_comb begin
    if (rst_n && beat_held) assume (beat_valid && beat_fg == fg_prev);
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  logic ecc_corr_table;
  logic ecc_uncorr_table;

  usk_run_encoder u_encoder (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (beats),
      .out  (runs)
  );

  usk_labeler u_labeler (
      .clk   (clk),
      .rst_n (rst_n),
      .runs  (runs),
      .featop(featop),
      .eqt   (eqt),
      .err   (err),
      .slots (slots)
  );

  usk_equiv_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .eqt       (eqt),
      .free      (free),
      .inject    ('0),
      .ecc_corr  (ecc_corr_table),
      .ecc_uncorr(ecc_uncorr_table)
  );

  // ===========================================================================
  // Operation stream rules and completion stand-in
  // ===========================================================================
  // The labeler must keep the rules that the feature-store proof assumes.
  // In turn a closed root comes back to the table some time later, and only
  // once, as the feature-store proof shows of the completion.
  assign free.valid = free_valid;
  assign free.label = free_label;

  usk_feat_rules #(
      .CHECK("assert")
  ) u_rules (
      .clk         (clk),
      .rst_n       (rst_n),
      .featop_valid(featop.valid),
      .featop_ready(featop.ready),
      .featop_data (featop.data),
      .free_valid  (free.valid),
      .free_ready  (free.ready),
      .free_label  (free.label)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  usk_label_prop u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_take    (beats.valid && beats.ready),
      .beat_data    (beats.data),
      .alloc_take   ({u_labeler.u_sweep.got1, u_labeler.u_sweep.got0}),
      .alloc_label  (u_labeler.u_sweep.fresh_label),
      .alloc_rank   ({u_labeler.u_sweep.final_star[1].rank, u_labeler.u_sweep.final_star[0].rank}),
      .merge_valid  (eqt.merge_valid),
      .merge_source (eqt.merge_source),
      .merge_target (eqt.merge_target),
      .merge_rank   (eqt.merge_rank),
      .merge_stored (eqt.merge_stored),
      .swap         (u_table.swap),
      .row_done     (eqt.row_done),
      .merge_hold   (eqt.merge_hold),
      .root_req     (eqt.root_req),
      .root_label   (eqt.root_label),
      .root_merged  (eqt.root_merged),
      .root_parent  (eqt.root_parent),
      .root_rank    (eqt.root_rank),
      .root_poison  (eqt.root_poison),
      .root_wait    (eqt.root_wait),
      .link_req     (eqt.link_req),
      .link_label   (eqt.link_label),
      .link_merged  (eqt.link_merged),
      .link_parent  (eqt.link_parent),
      .link_rank    (eqt.link_rank),
      .link_poison  (eqt.link_poison),
      .flat_valid   (eqt.flat_valid),
      .flat_ready   (eqt.flat_ready),
      .flat_winner  (eqt.flat_winner),
      .flat_loser   (eqt.flat_loser),
      .flat_poison  (eqt.flat_poison),
      .table_write  (u_table.root_write),
      .table_waddr  (u_table.root_waddr),
      .table_wparent(u_table.flat_wparent),
      .table_wrank  (u_table.flat_wrank),
      .release_valid(u_table.u_free.merged_valid),
      .release_label(u_table.u_free.merged_label),
      .free_valid   (free.valid & {DONE_LANES{free.ready}}),
      .free_label   (free.label),
      .featop_take  (featop.valid && featop.ready),
      .featop_data  (featop.data)
  );

endmodule
