// =============================================================================
// tb_core_rules.sv : feature operation stream rules bound in tb_core
// =============================================================================

bind tb_core usk_feat_rules #(
    .CHECK("sim")
) u_feat_rules (
    .clk         (clk),
    .rst_n       (rst_n),
    .featop_valid(featop.valid),
    .featop_ready(featop.ready),
    .featop_data (featop.data),
    .free_valid  (free.valid),
    .free_ready  (free.ready),
    .free_label  (free.label)
);
