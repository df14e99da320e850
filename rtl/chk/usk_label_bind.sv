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
    .ops_push         (u_ops.fo_push),
    .ops_next         (u_ops.fo_next),
    .ops_go           (go),
    .ops_read         (u_ops.fo_read),
    .ops_places       (u_ops.fo_count),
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
    .loser_label      (eqt.flat_loser),
    .mark_parity      (u_upper.parity),
    .mark_we          (u_upper.last_we),
    .mark_waddr       (u_upper.last_waddr),
    .mark_read        (u_upper.read_live),
    .mark_raddr       (u_upper.last_raddr)
);

// Flatten results are taken as they are resolved, a cycle before their
// registered write
bind usk_equiv_table usk_equiv_table_chk u_equiv_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flat_we({u_flatten.u_replay.out_valid}),
    .flat_waddr({u_flatten.u_replay.resolved[1].source, u_flatten.u_replay.resolved[0].source}),
    .flat_wparent(u_flatten.u_replay.root),
    .flat_wrank(u_flatten.u_replay.root_rank),
    .flat_entry_rank({
      u_flatten.u_replay.stage3_entry[1].rank, u_flatten.u_replay.stage3_entry[0].rank
    }),
    .flat_root_merged({
      merged_prev[u_flatten.u_replay.root[1]], merged_prev[u_flatten.u_replay.root[0]]
    }),
    .flat_start(swap),
    .flat_stored({
      u_flatten.u_replay.stage3_entry[1].stored, u_flatten.u_replay.stage3_entry[0].stored
    }),
    .merge_valid(eqt.merge_valid),
    .merge_hold(eqt.merge_hold),
    .link_req(eqt.link_req),
    .link_read(u_link.read),
    .link_merged(u_link.stage_merged),
    .root_asked(u_root.stage_valid),
    .root_merged(eqt.root_merged),
    .root_parent(eqt.root_parent),
    .root_poison(eqt.root_poison),
    .root_wait(eqt.root_wait),
    .merged_prev(merged_prev),
    .release_valid(release_valid),
    .release_label(release_label),
    .done_valid(free.valid),
    .done_ready(free.ready),
    .done_label(free.label),
    .alloc_count(eqt.alloc_count),
    .alloc_label(eqt.alloc_label),
    .alloc_take(eqt.alloc_take),
    .release_pop(u_free.rel_pop),
    .release_head({u_free.rel_second, u_free.rel_first}),
    .returned_valid(u_free.returned_valid),
    .returned_leave(u_free.returned_leave),
    .returned_label(u_free.returned_label),
    .push(u_free.push),
    .push_entry(u_free.push_entry)
);
