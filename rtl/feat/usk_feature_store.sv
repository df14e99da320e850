// =============================================================================
// usk_feature_store.sv : per-label feature records and update pipeline
// =============================================================================

module usk_feature_store
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           usk_featop_if.dst featop,
           usk_done_if.src   done,
    input  usk_inject_t      inject,
    output logic             ecc_corr,
    output logic             ecc_uncorr
);

  localparam int unsigned DONE_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(DONE_DEPTH + 1);
  localparam int unsigned HAZARD_STAGES = 6;

  // ===========================================================================
  // Input skid and operation list
  // ===========================================================================
  logic                       skid_valid;
  logic                       skid_ready;
  usk_featop_t                skid_data;
  logic                       list_valid;
  logic                       list_ready;
  usk_fop_t    [OP_SLOTS-1:0] list_ops;
  logic        [OP_SLOTS-1:0] list_mask;

  usk_skid #(
      .WIDTH($bits(usk_featop_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (featop.valid),
      .in_ready (featop.ready),
      .in_data  (featop.data),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_data)
  );

  usk_feat_delta u_delta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_valid),
      .in_ready (skid_ready),
      .in_data  (skid_data),
      .out_valid(list_valid),
      .out_ready(list_ready),
      .out_ops  (list_ops),
      .out_mask (list_mask)
  );

  // ===========================================================================
  // Serializer
  // ===========================================================================
  logic                    head_valid;
  usk_fop_t [OP_SLOTS-1:0] head_ops;
  logic     [OP_SLOTS-1:0] head_pending;
  logic     [OP_SLOTS-1:0] pick_onehot;
  usk_fop_t                pick_op;
  logic                    head_done;
  logic                    p0_valid;
  logic                    p0_load;
  logic                    p0_issue;
  usk_fop_t                p0_op;

  always_comb begin
    pick_onehot = head_pending & (~head_pending + OP_SLOTS'(1));
    pick_op     = '0;
    for (int i = 0; i < OP_SLOTS; i++) begin
      if (pick_onehot[i]) pick_op = head_ops[i];
    end
  end

  assign p0_load    = head_valid && (!p0_valid || p0_issue);
  assign head_done  = p0_load && head_pending == pick_onehot;
  assign list_ready = !head_valid || head_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      head_pending <= '0;
    end else if (list_ready) begin
      head_valid   <= list_valid && |list_mask;
      head_pending <= list_mask;
    end else if (p0_load) begin
      head_pending <= head_pending & ~pick_onehot;
    end
  end

  always_ff @(posedge clk) begin
    if (list_ready && list_valid) head_ops <= list_ops;
  end

  // ===========================================================================
  // Issue
  // ===========================================================================
  logic                           p1_valid;
  usk_fop_t                       p1_op;
  logic                           p1_adjacent;
  logic                           p2_valid;
  usk_fop_t                       p2_op;
  logic                           p2_adjacent;
  logic                           p3_valid;
  usk_fop_t                       p3_op;
  logic                           p3_adjacent;
  logic         [SOURCES_FWD-1:0] p3_select;
  logic                           mid_valid;
  logic                           mid_forward;
  logic                           out_valid;
  // Later stages are compared by kind and label only
  /* verilator lint_off UNUSEDSIGNAL */
  usk_fop_ctl_t                   mid_ctl;
  usk_fop_ctl_t                   out_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  usk_frec_t                      out_rec;
  // The oldest write is compared a stage earlier, as history_tag[HISTORY-2]
  /* verilator lint_off UNUSEDSIGNAL */
  usk_wtag_t    [    HISTORY-1:0] history_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           wr_busy;
  logic         [     BANK_W-1:0] wr_busy_bank;
  usk_wtag_t    [HAZARD_STAGES:1] stage_tag;
  logic                           uses_old;
  logic                           in_flight;
  logic                           adjacent;
  logic                           needs_read;
  logic                           bank_conflict;
  logic                           credit_block;
  logic                           emit_issue;
  logic         [   CREDIT_W-1:0] credits_used;
  logic                           done_pop;

  assign stage_tag[1] = '{p1_valid && op_writes(p1_op.ctl.kind), p1_op.ctl.label};
  assign stage_tag[2] = '{p2_valid && op_writes(p2_op.ctl.kind), p2_op.ctl.label};
  assign stage_tag[3] = '{p3_valid && op_writes(p3_op.ctl.kind), p3_op.ctl.label};
  assign stage_tag[4] = '{mid_valid && op_writes(mid_ctl.kind), mid_ctl.label};
  assign stage_tag[5] = '{out_valid && op_writes(out_ctl.kind), out_ctl.label};
  assign stage_tag[6] = history_tag[0];

  // A fresh label starts from the identity record, so it reads nothing
  function automatic logic op_uses_old(input usk_fop_e kind, input logic fresh);
    return kind != OP_END && !(kind == OP_ADD && fresh);
  endfunction

  // A label with a write still in flight is not read. The update stage
  // takes that write's record instead, so no operation waits for another.
  always_comb begin
    uses_old  = op_uses_old(p0_op.ctl.kind, p0_op.ctl.fresh);
    in_flight = 1'b0;
    for (int k = 1; k <= HAZARD_STAGES; k++) begin
      if (stage_tag[k].writes && stage_tag[k].label == p0_op.ctl.label) in_flight = 1'b1;
    end
  end

  assign adjacent      = p1_valid && p1_op.ctl.kind == OP_LOSER;
  assign needs_read    = uses_old && !in_flight;
  assign bank_conflict = needs_read && wr_busy && wr_busy_bank == p0_op.ctl.label[BANK_W-1:0];
  assign credit_block  = op_emits(p0_op.ctl.kind) && credits_used >= CREDIT_W'(DONE_DEPTH);
  assign p0_issue      = p0_valid && !bank_conflict && !credit_block;
  assign emit_issue    = p0_issue && op_emits(p0_op.ctl.kind);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p0_valid     <= 1'b0;
      credits_used <= '0;
    end else begin
      if (p0_load) begin
        p0_valid <= 1'b1;
      end else if (p0_issue) begin
        p0_valid <= 1'b0;
      end
      credits_used <= credits_used + CREDIT_W'(emit_issue) - CREDIT_W'(done_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (p0_load) p0_op <= pick_op;
  end

  // ===========================================================================
  // Read stages and forwarding choice
  // ===========================================================================
  // Two stages ahead of the update, the youngest write of the same label is
  // found among the stages that will then sit from one to six places ahead.
  usk_wtag_t [SOURCES_FWD-1:0] source_tag;
  logic      [SOURCES_FWD-1:0] select;

  assign source_tag[SRC_MID] = stage_tag[3];
  assign source_tag[SRC_OUT] = stage_tag[4];
  for (genvar i = 0; i < HISTORY; i++) begin : g_source
    assign source_tag[SRC_HISTORY+i] = (i == 0) ? stage_tag[5] : history_tag[i-1];
  end

  always_comb begin
    select = '0;
    for (int i = SOURCES_FWD - 1; i >= 0; i--) begin
      if (source_tag[i].writes && source_tag[i].label == p2_op.ctl.label) begin
        select    = '0;
        select[i] = 1'b1;
      end
    end
    if (!op_uses_old(p2_op.ctl.kind, p2_op.ctl.fresh)) select = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      p1_valid <= p0_issue;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_issue) begin
      p1_op       <= p0_op;
      p1_adjacent <= adjacent;
    end
    if (p1_valid) begin
      p2_op       <= p1_op;
      p2_adjacent <= p1_adjacent;
    end
    if (p2_valid) begin
      p3_op       <= p2_op;
      p3_adjacent <= p2_adjacent;
      p3_select   <= select;
    end
  end

  // ===========================================================================
  // Banks and update
  // ===========================================================================
  usk_frec_t rd_rec;
  logic      rd_double;
  logic      wr_en;

  // The write of a label whose successor took it from the stage just ahead is
  // dropped, because the successor writes the combined record a cycle later.
  assign wr_en = stage_tag[5].writes && !(stage_tag[4].writes && mid_forward);

  usk_feat_banks u_banks (
      .clk         (clk),
      .rst_n       (rst_n),
      .inject      (inject),
      .rd_en       (p0_issue && needs_read),
      .rd_label    (p0_op.ctl.label),
      .rd_rec      (rd_rec),
      .rd_double   (rd_double),
      .wr_en       (wr_en),
      .wr_label    (out_ctl.label),
      .wr_rec      (out_rec),
      .wr_busy     (wr_busy),
      .wr_busy_bank(wr_busy_bank),
      .ecc_corr    (ecc_corr),
      .ecc_uncorr  (ecc_uncorr)
  );

  usk_feat_apply u_apply (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (p3_valid),
      .in_ctl     (p3_op.ctl),
      .in_select  (p3_select),
      .in_adjacent(p3_adjacent),
      .in_delta   (p3_op.delta),
      .ram_rec    (rd_rec),
      .ram_double (rd_double),
      .mid_valid  (mid_valid),
      .mid_ctl    (mid_ctl),
      .mid_forward(mid_forward),
      .out_valid  (out_valid),
      .out_ctl    (out_ctl),
      .out_rec    (out_rec),
      .history_tag(history_tag)
  );

  // ===========================================================================
  // Done queue
  // ===========================================================================
  usk_done_t                done_entry;
  logic                     done_push;
  // Issue holds a credit for every entry, so the queue is never full when
  // pushed. Its ready and count are left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     done_push_ready;
  logic      [CREDIT_W-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    done_entry = '0;
    if (out_ctl.kind == OP_END) begin
      done_entry.frame_end = 1'b1;
      done_entry.slot      = out_ctl.end_info.slot;
      done_entry.end_info  = out_ctl.end_info;
    end else begin
      done_entry.label    = out_ctl.label;
      done_entry.slot     = out_ctl.slot;
      done_entry.poison   = out_rec.poison;
      done_entry.feat     = out_rec.feat;
      done_entry.last_end = out_rec.last_end;
    end
  end

  assign done_push = out_valid && op_emits(out_ctl.kind);
  assign done_pop  = done.valid && done.ready;

  usk_fifo #(
      .WIDTH($bits(usk_done_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_ready (done_push_ready),
      .in_data  (done_entry),
      .out_valid(done.valid),
      .out_ready(done.ready),
      .out_data (done.data),
      .count    (done_count)
  );

endmodule
