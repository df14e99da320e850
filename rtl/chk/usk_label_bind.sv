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
    .merge_valid      ({u_sweep.decision[1].valid, u_sweep.decision[0].valid}),
    .merge_source     ({u_sweep.decision[1].source, u_sweep.decision[0].source}),
    .merge_target     ({u_sweep.decision[1].target, u_sweep.decision[0].target}),
    .merge_target_rank({u_sweep.decision[1].rank, u_sweep.decision[0].rank}),
    .merge_source_rank(u_sweep.source_rank),
    .alloc_take       ({u_sweep.got1, u_sweep.got0}),
    .alloc_label      (u_sweep.fresh_label),
    .close_valid      (u_retire.close_valid),
    .close_label      (u_retire.close_label),
    .loser_valid      (eqt.flat_valid & {2{eqt.flat_ready}}),
    .loser_label      (eqt.flat_loser)
);

bind usk_equiv_table usk_equiv_table_chk u_equiv_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flat_we(flat_we),
    .flat_waddr(flat_waddr),
    .flat_wparent(flat_wparent),
    .flat_wrank(flat_wrank),
    .flat_entry_rank({
      u_flatten.u_replay.stage2_entry[1].rank, u_flatten.u_replay.stage2_entry[0].rank
    }),
    .flat_root_merged({merged_prev[flat_wparent[1]], merged_prev[flat_wparent[0]]}),
    .flat_start(swap),
    .flat_stored({
      u_flatten.u_replay.stage2_entry[1].stored, u_flatten.u_replay.stage2_entry[0].stored
    }),
    .release_valid(release_valid),
    .release_label(release_label),
    .done_valid(free.valid),
    .done_ready(free.ready),
    .done_label(free.label),
    .alloc_count(eqt.alloc_count),
    .alloc_label(eqt.alloc_label),
    .alloc_take(eqt.alloc_take)
);
