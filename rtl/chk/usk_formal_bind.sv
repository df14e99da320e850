// =============================================================================
// usk_formal_bind.sv : simulation twins of the formal properties
// =============================================================================

bind usk_fifo usk_fifo_formal_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_formal_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind usk_error_log usk_error_log_formal_chk #(
    .DEPTH(DEPTH)
) u_error_log_formal_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .event_valid(event_valid),
    .event_err  (event_err),
    .pop        (pop),
    .count      (count),
    .lost       (lost),
    .queue_lost (labeler_lost),
    .head       (head),
    .head_valid (head_valid)
);

bind usk_context usk_context_formal_chk u_context_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit_req   (commit.req),
    .commit_ack   (commit.ack),
    .commit_slot  (commit.slot),
    .info         (slots.info),
    .release_valid(slots.release_valid),
    .release_slot (slots.release_slot),
    .hist_free    (hist_free)
);

// Ring indices past RING_SLOTS are never taken as boundaries, so the rings of
// a test must be smaller.
bind usk_record_dma usk_record_dma_formal_chk #(
    .RING_SLOTS(16384)
) u_record_dma_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rec_valid    (rec.valid),
    .rec_ready    (rec.ready),
    .rec_data     (rec.data),
    .cam_cfg      (cam_cfg),
    .issue_valid  (u_ring.issue_valid),
    .issue_cam    (u_ring.issue_cam),
    .issue_index  (u_ring.issue_index),
    .cam_stat     (cam_stat),
    .release_valid(slots.release_valid),
    .release_slot (slots.release_slot)
);

bind usk_top usk_label_formal_chk u_label_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .beat_take    (morph_beat.valid && morph_beat.ready),
    .beat_data    (morph_beat.data),
    .alloc_take   ({u_labeler.u_sweep.got1, u_labeler.u_sweep.got0}),
    .alloc_label  (u_labeler.u_sweep.fresh_label),
    .alloc_rank   ({u_labeler.u_sweep.final_star[1].rank, u_labeler.u_sweep.final_star[0].rank}),
    .merge_valid  (eqt.merge_valid),
    .merge_source (eqt.merge_source),
    .merge_target (eqt.merge_target),
    .merge_rank   (eqt.merge_rank),
    .merge_stored (eqt.merge_stored),
    .swap         (u_equiv_table.swap),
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
    .table_write  (u_equiv_table.root_write),
    .table_waddr  (u_equiv_table.root_waddr),
    .table_wparent(u_equiv_table.flat_wparent),
    .table_wrank  (u_equiv_table.flat_wrank),
    .release_valid(u_equiv_table.u_free.merged_valid),
    .release_label(u_equiv_table.u_free.merged_label),
    .free_valid   (free.valid & {usk_pkg::DONE_LANES{free.ready}}),
    .free_label   (free.label),
    .featop_take  (featop.valid && featop.ready),
    .featop_data  (featop.data)
);

bind usk_top usk_feat_formal_chk u_feat_formal_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .featop_valid(featop.valid),
    .featop_ready(featop.ready),
    .featop_data (featop.data),
    .done_take   (done.valid & {usk_pkg::DONE_LANES{done.ready}}),
    .done_data   (done.data),
    .rec_take    (rec.valid && rec.ready),
    .rec_data    (rec.data),
    .free_valid  (free.valid),
    .free_ready  (free.ready),
    .free_label  (free.label)
);

bind usk_top usk_feat_rules #(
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

// The free list twin sits in the table, which also sees the merges
bind usk_equiv_table usk_eqt_free_formal_chk u_free_formal_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .merged_valid  (u_free.merged_valid),
    .merged_label  (u_free.merged_label),
    .merged_room   (u_free.merged_room),
    .merge_valid   (eqt.merge_valid),
    .merge_source  (eqt.merge_source),
    .merge_target  (eqt.merge_target),
    .done_valid    (u_free.done_valid),
    .done_ready    (u_free.done_ready),
    .done_label    (u_free.done_label),
    .alloc_take    (u_free.alloc_take),
    .alloc_label   (u_free.alloc_label),
    .push          (u_free.push),
    .push_entry    (u_free.push_entry),
    .virgin_next   (u_free.virgin_next),
    .fetch_valid   (u_free.fetch_valid),
    .fetch_virgin  (u_free.fetch_virgin),
    .fetched       (u_free.fetched),
    .check_valid   (u_free.check_valid),
    .check_label   (u_free.check_label),
    .buf_label     (u_free.buf_label),
    .buf_head      (u_free.buf_head),
    .buf_count     (u_free.buf_count),
    .rel_mem       (u_free.rel_mem),
    .rel_head      (u_free.rel_head),
    .rel_count     (u_free.rel_count),
    .returned_valid(u_free.returned_valid),
    .returned_label(u_free.returned_label)
);

bind usk_eqt_flatten usk_eqt_log_formal_chk u_log_formal_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .append_valid  (append_valid),
    .hold_valid    (hold_valid),
    .start_pending (start_pending),
    .bank_cur      (bank_cur),
    .count_cur     (count_cur),
    .count_prev    (count_prev),
    .busy          (busy),
    .flat_bank     (flat_bank),
    .flat_count    (flat_count),
    .early_valid   (early_job.valid),
    .early_bank    (early_job.bank),
    .early_count   (early_job.count),
    .late_valid    (late_job.valid),
    .late_bank     (late_job.bank),
    .late_count    (late_job.count),
    .release_active(release_active),
    .release_stored(release_stored),
    .bank_rel      (bank_rel),
    .rel_count     (rel_count),
    .free_left     (free_left),
    .free_index    (free_index),
    .release_stage (release_stage),
    .release_word  (release_word)
);

// The link twin keeps its own reference state, because the link checks read
// the tree of the current row
bind usk_top usk_eqt_link_formal_chk u_eqt_link_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_take   ({u_labeler.u_sweep.got1, u_labeler.u_sweep.got0}),
    .alloc_label  (u_labeler.u_sweep.fresh_label),
    .alloc_rank   ({u_labeler.u_sweep.final_star[1].rank, u_labeler.u_sweep.final_star[0].rank}),
    .merge_valid  (eqt.merge_valid),
    .merge_source (eqt.merge_source),
    .merge_target (eqt.merge_target),
    .merge_stored (eqt.merge_stored),
    .merge_word   (u_equiv_table.merge_word),
    .merge_hold   (eqt.merge_hold),
    .swap         (u_equiv_table.swap),
    .row_done     (eqt.row_done),
    .merged_cur   (u_equiv_table.merged_cur),
    .root_req     (eqt.root_req),
    .root_label   (eqt.root_label),
    .link_req     (eqt.link_req),
    .link_label   (eqt.link_label),
    .release_valid(u_equiv_table.u_free.merged_valid),
    .release_label(u_equiv_table.u_free.merged_label),
    .free_valid   (free.valid & {usk_pkg::DONE_LANES{free.ready}}),
    .free_label   (free.label),
    .queue_count0 (u_equiv_table.u_link.g_copy[0].u_copy.queue_count),
    .queue_count1 (u_equiv_table.u_link.g_copy[1].u_copy.queue_count),
    .copy_hold0   (u_equiv_table.u_link.g_copy[0].u_copy.hold),
    .copy_hold1   (u_equiv_table.u_link.g_copy[1].u_copy.hold),
    .stage_valid  (u_equiv_table.u_link.stage_valid),
    .stage_read   (u_equiv_table.u_link.stage_read),
    .stage_merged (u_equiv_table.u_link.stage_merged),
    .stage_label  (u_equiv_table.u_link.stage_label),
    .copy_rdata   (u_equiv_table.u_link.copy_rdata)
);

// Root copies of the table proof
bind usk_equiv_table usk_eqt_root_formal_chk u_eqt_root_formal_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .root_write  (root_write),
    .root_waddr  (root_waddr),
    .root_wword  (root_wword),
    .stage2_valid(u_flatten.u_replay.stage2_valid),
    .stage3_valid(u_flatten.u_replay.stage3_valid),
    .write_valid (u_flatten.u_replay.write_valid),
    .queue_count0(u_root.g_copy[0].u_root.queue_count),
    .queue_count1(u_root.g_copy[1].u_root.queue_count),
    .copy_hold0  (u_root.g_copy[0].u_root.hold),
    .copy_hold1  (u_root.g_copy[1].u_root.hold),
    .copy_re     ({u_root.g_copy[1].u_root.re, u_root.g_copy[0].u_root.re}),
    .copy_grant  ({u_root.g_copy[1].u_root.grant, u_root.g_copy[0].u_root.grant}),
    .copy_raddr  ({u_root.g_copy[1].u_root.raddr, u_root.g_copy[0].u_root.raddr}),
    .copy_rdata  ({u_root.g_copy[1].u_root.rdata, u_root.g_copy[0].u_root.rdata})
);

// The flatten twin reads the reference state of the link twin
bind usk_top usk_eqt_flat_formal_chk u_eqt_flat_formal_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .live             (u_eqt_link_formal_chk.live),
    .rank             (u_eqt_link_formal_chk.rank),
    .snap_root        (u_eqt_link_formal_chk.snap_root),
    .root_of          (u_eqt_link_formal_chk.root_of),
    .merge_valid      (eqt.merge_valid),
    .merge_source     (eqt.merge_source),
    .merge_target     (eqt.merge_target),
    .merged_prev      (u_equiv_table.merged_prev),
    .flat_written     (u_equiv_table.flat_written),
    .busy             (u_equiv_table.u_flatten.busy),
    .flat_count       (u_equiv_table.u_flatten.flat_count),
    .flat_left        (u_equiv_table.u_flatten.flat_left),
    .stage1_valid     (u_equiv_table.u_flatten.stage1_valid),
    .stage1_high      (u_equiv_table.u_flatten.stage1_high),
    .stage1_word      (u_equiv_table.u_flatten.stage1_word),
    .stage1_live      (u_equiv_table.u_flatten.stage1_live),
    .flat_lost        (u_equiv_table.u_flatten.flat_lost),
    .flat_entry       (u_equiv_table.u_flatten.flat_entry),
    .queue_count      (u_equiv_table.u_flatten.u_replay.queue_count),
    .queue            (u_equiv_table.u_flatten.u_replay.queue),
    .head_ready       (u_equiv_table.u_flatten.u_replay.head_ready),
    .merged_held      (u_equiv_table.u_flatten.u_replay.merged_held),
    .written_held     (u_equiv_table.u_flatten.u_replay.written_held),
    .stage2_valid     (u_equiv_table.u_flatten.u_replay.stage2_valid),
    .stage2_entry     (u_equiv_table.u_flatten.u_replay.stage2_entry),
    .stage2_live      (u_equiv_table.u_flatten.u_replay.stage2_live),
    .stage2_lost      (u_equiv_table.u_flatten.u_replay.stage2_lost),
    .stage2_merged    (u_equiv_table.u_flatten.u_replay.stage2_merged),
    .stage2_inner     (u_equiv_table.u_flatten.u_replay.stage2_inner),
    .stage2_read      (u_equiv_table.u_flatten.u_replay.stage2_read),
    .table_parent     (u_equiv_table.u_flatten.u_replay.table_parent),
    .table_rank       (u_equiv_table.u_flatten.u_replay.table_rank),
    .table_lost       (u_equiv_table.u_flatten.u_replay.table_lost),
    .stage3_valid     (u_equiv_table.u_flatten.u_replay.stage3_valid),
    .stage3_entry     (u_equiv_table.u_flatten.u_replay.stage3_entry),
    .stage3_live      (u_equiv_table.u_flatten.u_replay.stage3_live),
    .stage3_lost      (u_equiv_table.u_flatten.u_replay.stage3_lost),
    .stage3_merged    (u_equiv_table.u_flatten.u_replay.stage3_merged),
    .stage3_inner     (u_equiv_table.u_flatten.u_replay.stage3_inner),
    .stage3_read      (u_equiv_table.u_flatten.u_replay.stage3_read),
    .stage3_table_lost(u_equiv_table.u_flatten.u_replay.stage3_table_lost),
    .stage3_parent    (u_equiv_table.u_flatten.u_replay.stage3_parent),
    .stage3_rank      (u_equiv_table.u_flatten.u_replay.stage3_rank),
    .forward          (u_equiv_table.u_flatten.u_replay.forward),
    .write_valid      (u_equiv_table.u_flatten.u_replay.write_valid),
    .out_data         (u_equiv_table.u_flatten.u_replay.out_data),
    .out_head         (u_equiv_table.u_flatten.u_replay.out_head),
    .out_tail         (u_equiv_table.u_flatten.u_replay.out_tail),
    .out_count        (u_equiv_table.u_flatten.u_replay.out_count)
);

// The root lookup twin reads the reference state of the link and root twins
bind usk_top usk_eqt_lookup_formal_chk u_eqt_lookup_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .live         (u_eqt_link_formal_chk.live),
    .rank         (u_eqt_link_formal_chk.rank),
    .snap_root    (u_eqt_link_formal_chk.snap_root),
    .root_of      (u_eqt_link_formal_chk.root_of),
    .stored_prev  (u_eqt_link_formal_chk.u_track.stored_prev),
    .born_cur     (u_eqt_link_formal_chk.u_track.born_cur),
    .root_at_start(u_eqt_link_formal_chk.u_track.root_at_start),
    .lookups_open (u_eqt_link_formal_chk.u_track.lookups_open),
    .link_written (u_eqt_link_formal_chk.link_written),
    .link_word    (u_eqt_link_formal_chk.link_word),
    .root_written (u_equiv_table.u_eqt_root_formal_chk.root_written),
    .root_word    (u_equiv_table.u_eqt_root_formal_chk.root_word),
    .merge_valid  (eqt.merge_valid),
    .merge_source (eqt.merge_source),
    .merge_target (eqt.merge_target),
    .merge_hold   (eqt.merge_hold),
    .merged_cur   (u_equiv_table.merged_cur),
    .merged_prev  (u_equiv_table.merged_prev),
    .flat_written (u_equiv_table.flat_written),
    .root_req     (eqt.root_req),
    .root_label   (eqt.root_label),
    .queue_count0 (u_equiv_table.u_root.g_copy[0].u_link.queue_count),
    .queue_count1 (u_equiv_table.u_root.g_copy[1].u_link.queue_count),
    .copy_hold    (u_equiv_table.u_root.link_copy_hold),
    .copy_re      (u_equiv_table.u_root.link_read),
    .copy_raddr   (eqt.root_label),
    .copy_rdata   ({u_equiv_table.u_root.rdata[1], u_equiv_table.u_root.rdata[0]}),
    .cache_valid  ({u_equiv_table.u_root.cache[1].valid, u_equiv_table.u_root.cache[0].valid}),
    .cache_label  ({u_equiv_table.u_root.cache[1].label, u_equiv_table.u_root.cache[0].label}),
    .cache_merged ({u_equiv_table.u_root.cache[1].merged, u_equiv_table.u_root.cache[0].merged}),
    .cache_parent ({u_equiv_table.u_root.cache[1].parent, u_equiv_table.u_root.cache[0].parent}),
    .cache_rank   ({u_equiv_table.u_root.cache[1].rank, u_equiv_table.u_root.cache[0].rank}),
    .cache_poison ({u_equiv_table.u_root.cache[1].poison, u_equiv_table.u_root.cache[0].poison})
);
