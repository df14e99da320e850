# =============================================================================
# feat.sby : feature store and completion at 16 labels, bounded
# =============================================================================
# The store is driven by any operation stream that keeps the rules of
# usk_feat_rules, which label.sby proves of the labeler and the table. The
# completion must in turn offer only closed labels, which label.sby assumes.
# A slot is named again only after the frame-end record of its last frame has
# left, as the record DMA releases it. The build matches label.sby, so the
# operation fields are the same. Every slot's context is zero, so the area
# and border filters are off.
#
# Task bmc checks every property to depth 11. A frame end with no component
# reaches the completion at step 11, and from there the frame-end checks
# stall abc bmc3 and yices alike, so they are never exercised. Task records
# leaves them out and reaches depth 19, which takes in the first component
# dones at steps 17 and 18 but stops before the first free at step 19, on
# which abc bmc3 had not finished after 7 minutes. The cover task reaches
# the first merge at step 2, the second frame-end record, of two empty
# frames, at step 15, the first free at step 19, the first component record
# at step 20 and a frame-end record after two component records at step 22.
# It had not reached the end record of a second frame with a merge when it
# was stopped during step 23.

[tasks]
bmc: default
records: default
cover

[options]
bmc: mode bmc
bmc: depth 11
records: mode bmc
records: depth 19
cover: mode cover
cover: depth 32

[engines]
bmc: abc bmc3
records: abc bmc3
cover: smtbmc yices

[script]
# SECDED stand-ins keep the parity trees out of the solver, as nothing is
# injected. The RAM stand-in keeps the first 32 words of the record queue,
# which no bounded run here fills, and is exact for every smaller RAM.
# Memories become flops so that unread fields drop out.
~records: read_slang --top usk_feat_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=2 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_featop_if.sv usk_done_if.sv usk_rec_if.sv usk_free_if.sv usk_slot_if.sv usk_limg_if.sv usk_err_if.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_secded_enc.sv usk_secded_dec.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_lfsr.sv usk_feat_pkg.sv usk_feat_burst.sv usk_feat_delta.sv usk_feat_dispatch.sv usk_feat_sched.sv usk_feat_banks.sv usk_feat_apply.sv usk_feat_acc.sv usk_feat_retire.sv usk_feature_store.sv usk_comp_format.sv usk_completion.sv usk_feat_rules.sv usk_feat_track.sv usk_feat_prop.sv usk_feat_fv.sv 
records: read_slang --top usk_feat_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=2 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 -DUSK_FV_SKIP_FRAME_END usk_pkg.sv usk_featop_if.sv usk_done_if.sv usk_rec_if.sv usk_free_if.sv usk_slot_if.sv usk_limg_if.sv usk_err_if.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_secded_enc.sv usk_secded_dec.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_lfsr.sv usk_feat_pkg.sv usk_feat_burst.sv usk_feat_delta.sv usk_feat_dispatch.sv usk_feat_sched.sv usk_feat_banks.sv usk_feat_apply.sv usk_feat_acc.sv usk_feat_retire.sv usk_feature_store.sv usk_comp_format.sv usk_completion.sv usk_feat_rules.sv usk_feat_track.sv usk_feat_prop.sv usk_feat_fv.sv 
prep -top usk_feat_fv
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
