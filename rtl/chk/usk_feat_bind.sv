// =============================================================================
// usk_feat_bind.sv : checker binds for feature store and completion
// =============================================================================

bind usk_feature_store usk_feature_store_chk u_feature_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .featop_valid   (featop.valid),
    .featop_ready   (featop.ready),
    .featop_data    (featop.data),
    .done_valid     (done.valid),
    .done_ready     (done.ready),
    .done_data      (done.data),
    .run_valid      (limg.run_valid),
    .run_ready      (limg.run_ready),
    .run_data       (limg.run),
    .link_valid     (limg.link_valid),
    .link_ready     (limg.link_ready),
    .link_data      (limg.link),
    .bank_rd_en     (bank_rd_en),
    .bank_write     (bank_write),
    .lane_read      (issue_valid & issue_read),
    .issue_ctl      ({issue_op[1].ctl, issue_op[0].ctl}),
    .p1_valid       (p1_valid),
    .p1_ctl         ({p1_op[1].ctl, p1_op[0].ctl}),
    .p2_valid       (p2_valid),
    .p2_ctl         ({p2_op[1].ctl, p2_op[0].ctl}),
    .p3_valid       (p3_valid),
    .p3_ctl         ({p3_op[1].ctl, p3_op[0].ctl}),
    .p3_select      (p3_select),
    .mid_valid      (mid_valid),
    .mid_ctl        (mid_ctl),
    .out_valid      (out_valid),
    .out_ctl        (out_ctl),
    .wr_en          (wr_en),
    .done_push      (done_push),
    .done_push_ready(u_retire.done_push_ready),
    .link_push      (link_push),
    .link_push_ready(u_retire.link_push_ready),
    .rob_free       (rob_free)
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
