// =============================================================================
// usk_label_bind.sv : checker binds for the labeler and table
// =============================================================================

bind usk_labeler usk_labeler_chk u_labeler_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .runs_valid       (runs.valid),
    .runs_ready       (runs.ready),
    .runs_data        (runs.data),
    .featop_valid     (featop.valid),
    .featop_ready     (featop.ready),
    .featop_data      (featop.data),
    .merge_valid      (u_sweep.decision.valid),
    .merge_source     (u_sweep.decision.source),
    .merge_target     (u_sweep.decision.target),
    .merge_target_rank(u_sweep.decision.rank),
    .merge_source_rank(u_sweep.decision_source_rank),
    .alloc_take       (eqt.alloc_take),
    .alloc_label      (eqt.alloc_label),
    .close_valid      (u_sweep.retire_close),
    .close_label      (u_sweep.retire_top.root),
    .loser_valid      (u_sweep.flat_take),
    .loser_label      (eqt.flat_loser)
);

bind usk_equiv_table usk_equiv_table_chk u_equiv_table_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flat_we         (flat_we),
    .flat_waddr      (flat_waddr),
    .flat_wparent    (flat_wparent),
    .flat_wrank      (flat_wrank),
    .flat_entry_rank (u_flatten.stage2_entry.rank),
    .flat_root_merged(merged_prev[flat_wparent]),
    .flat_start      (swap),
    .flat_read       (flat_re),
    .root_req        (eqt.root_req),
    .flat_stored     (u_flatten.stage2_entry.stored),
    .release_valid   (release_valid),
    .release_label   (release_label),
    .done_valid      (free.valid),
    .done_ready      (free.ready),
    .done_label      (free.label),
    .alloc_valid     (eqt.alloc_valid),
    .alloc_take      (eqt.alloc_take),
    .alloc_label     (eqt.alloc_label)
);
