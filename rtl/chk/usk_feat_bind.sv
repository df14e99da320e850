// =============================================================================
// usk_feat_bind.sv : checker binds for feature store and completion
// =============================================================================

bind usk_feature_store usk_feature_store_chk #(
    .STAGES     (HAZARD_STAGES),
    .BANK_W     (usk_feat_pkg::BANK_W),
    .FWD_SOURCES(usk_feat_pkg::SOURCES_FWD)
) u_feature_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .featop_valid   (featop.valid),
    .featop_ready   (featop.ready),
    .featop_data    (featop.data),
    .done_valid     (done.valid),
    .done_ready     (done.ready),
    .done_data      (done.data),
    .rd_en          (p0_issue && needs_read),
    .rd_label       (p0_op.ctl.label),
    .wr_busy        (wr_busy),
    .wr_busy_bank   (wr_busy_bank),
    .stage_tag      (stage_tag),
    .p3_valid       (p3_valid),
    .p3_uses_old    (op_uses_old(p3_op.ctl.kind, p3_op.ctl.fresh)),
    .p3_select      (p3_select),
    .done_push      (done_push),
    .done_push_ready(done_push_ready)
);

bind usk_completion usk_completion_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .ECC_SOURCES(ECC_SOURCES)
) u_completion_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ecc_corr  (ecc_corr),
    .ecc_uncorr(ecc_uncorr),
    .done_valid(done.valid),
    .done_ready(done.ready),
    .done_data (done.data),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_entry(push_entry),
    .rec_valid (rec.valid),
    .rec_ready (rec.ready),
    .rec_data  (rec.data),
    .free_valid(free.valid),
    .free_ready(free.ready),
    .free_label(free.label),
    .c2_drop   (c2_drop),
    .c2_pushed (c2_pushed)
);
