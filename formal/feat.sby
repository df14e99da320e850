# =============================================================================
# feat.sby : feature store and completion at 16 labels
# =============================================================================
# The store is driven by any operation stream that keeps the rules of
# usk_feat_rules, which label.sby checks of the labeler and the table, and
# the completion must in turn offer only closed labels. A slot is named
# again only after the frame-end record of its last frame has left the
# queue, as the record DMA releases it. Every slot's context is zero, so
# the area and border filters are off. The build is trimmed
# (USK_FEAT_TRIM), so a record holds only the area and the bounding box,
# which the filter reads. The other fields, the label image and the gray
# statistics are not covered here.
#
# The claim is split at the records that leave the store. Task sum states
# by 1-induction, with the store and the completion cut away, that the
# pixels counted in a frame always equal the areas of its open labels, of
# its closed labels that wait for their records and of its records, and so
# that at the frame end the areas of the frame's records add up to its
# pixels. It watches one slot, chosen freely and then held, and takes the
# record properties as given: the records of a transfer keep the lane
# rules of the done interface, every record is of a closed label not yet
# recorded, in that label's slot, with the area of its runs and of the
# labels merged into it, a frame-end record comes after every record of
# its frame, and a label is freed only after its record. The solvers have
# not decided it, as the sums over labels are hard for them, so it is left
# out of the default tasks and run by make formal-feat-sum.
#
# Those record properties are checked on the store and the completion in
# bounded form only. Task bmc checks them all to depth 11, when the first
# frame end reaches the completion, but before the first component record,
# which can come no earlier than step 18. Task records leaves out the
# frame-end checks and runs to depth 19, which takes in that first record,
# and task deep checks them all to depth 40. All three run outside CI, bmc
# by make formal-feat because it takes about two and a half
# processor-minutes, and the others by make formal-feat-deep because step 18
# of records has not yet been decided and deep has not been run. Tasks
# records_kind (k-induction at depth 8) and records_pdr (abc pdr) try the
# same properties, with the frame-end checks, unbounded. No helper invariants of the store's pipeline
# are written, so neither has proved them, and both run outside CI by make
# formal-feat-unbounded.
#
# The record queue's RAM stand-in keeps its first 32 words and is exact for
# the bounded tasks, because at most one record is pushed a cycle and none
# before step 11. In the unbounded tasks a read past those words gives a
# free value, which only widens what is checked.

[tasks]
sum
bmc: default
records
records_kind unbounded
records_pdr unbounded
deep
cover

[options]
sum: mode prove
sum: depth 1
bmc: mode bmc
bmc: depth 11
records: mode bmc
records: depth 19
records_kind: mode prove
records_kind: depth 8
records_pdr: mode prove
deep: mode bmc
deep: depth 40
cover: mode cover
cover: depth 40

[engines]
sum: smtbmc bitwuzla
bmc: abc bmc3
records: abc bmc3
records_kind: smtbmc yices
records_pdr: abc pdr
deep: abc bmc3
cover: smtbmc yices

[script]
# SECDED stand-ins keep the parity trees out of the solver, as nothing is
# injected. The RAM stand-in keeps the first 32 words of the record queue.
# Memories become flops so that unread fields drop out.
read_slang --top usk_feat_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=2 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 -DUSK_FEAT_TRIM=1 usk_pkg.sv usk_featop_if.sv usk_done_if.sv usk_rec_if.sv usk_free_if.sv usk_slot_if.sv usk_limg_if.sv usk_err_if.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_secded_enc.sv usk_secded_dec.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_lfsr.sv usk_feat_pkg.sv usk_feat_burst.sv usk_feat_delta.sv usk_feat_dispatch.sv usk_feat_sched.sv usk_feat_banks.sv usk_feat_apply.sv usk_feat_acc.sv usk_feat_retire.sv usk_feature_store.sv usk_comp_format.sv usk_completion.sv usk_feat_rules.sv usk_feat_track.sv usk_feat_prop.sv usk_feat_fv.sv
sum: proc
sum: cutpoint w:featop.ready w:done.valid w:done.data w:rec.valid w:rec.data w:free.valid w:free.label
sum: opt_clean
prep -top usk_feat_fv
sum: chformal -assert2assume c:*p_done_lanes c:*p_done_owed c:*p_done_slot c:*p_done_area_label c:*p_done_all c:*p_done_ended c:*p_ended_pending c:*p_free_recorded c:*p_free_closed
sum: chformal -assert -remove c:*p_done_unlabeled c:*p_queue_area c:*p_queue_count
sum: chformal -cover -remove
bmc: chformal -assert -remove c:*h_* c:*p_done_area c:*p_queue_area
bmc: chformal -cover -remove
records: chformal -assert -remove c:*h_* c:*p_done_area c:*p_queue_area c:*p_done_all c:*p_done_ended c:*p_done_unlabeled c:*p_queue_count
records: chformal -cover -remove
unbounded: chformal -assert -remove c:*h_area_sum c:*h_live_sum c:*h_owed_sum c:*h_ended_open c:*h_ended_counted c:*p_done_area c:*p_queue_area c:*p_queue_count
unbounded: chformal -cover -remove
deep: chformal -assert -remove c:*h_* c:*p_done_area c:*p_queue_area
deep: chformal -cover -remove
memory_map
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/pkg/usk_pkg.sv
rtl/if/usk_featop_if.sv
rtl/if/usk_done_if.sv
rtl/if/usk_rec_if.sv
rtl/if/usk_free_if.sv
rtl/if/usk_slot_if.sv
rtl/if/usk_limg_if.sv
rtl/if/usk_err_if.sv
rtl/prim/usk_ram_sp_macro.sv
rtl/prim/usk_ram_sp.sv
rtl/prim/usk_ram_1r1w_macro.sv
formal/abstract/kept/usk_ram_1r1w.sv
formal/abstract/usk_secded_enc.sv
formal/abstract/usk_secded_dec.sv
rtl/prim/usk_fifo_flop.sv
rtl/prim/usk_fifo.sv
rtl/prim/usk_skid.sv
rtl/prim/usk_lfsr.sv
rtl/feat/usk_feat_pkg.sv
rtl/feat/usk_feat_burst.sv
rtl/feat/usk_feat_delta.sv
rtl/feat/usk_feat_dispatch.sv
rtl/feat/usk_feat_sched.sv
rtl/feat/usk_feat_banks.sv
rtl/feat/usk_feat_apply.sv
rtl/feat/usk_feat_acc.sv
rtl/feat/usk_feat_retire.sv
rtl/feat/usk_feature_store.sv
rtl/feat/usk_comp_format.sv
rtl/feat/usk_completion.sv
formal/usk_feat_rules.sv
formal/usk_feat_track.sv
formal/usk_feat_prop.sv
formal/usk_feat_fv.sv
