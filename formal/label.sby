# =============================================================================
# label.sby : bounded labeler and table proof, 16 pixels and labels
# =============================================================================
# Frames of one or two rows, two being the fewest with a merge, of any width
# up to 16 pixels, back to back with any gaps between beats. The stimulus
# picks the size once after reset. The labeler and the table must keep the
# feature operation rules of usk_feat_rules, which feat.sby assumes, and the
# completion stand-in offers only closed labels, which feat.sby proves of the
# completion.
#
# Task bmc, the one that CI runs, is bounded at depth 18, which ends before
# the first merge. It keeps the model at word level and runs bitwuzla,
# which took about two thirds of the processor time of abc bmc3 on the
# gate-level model. Its cover task reaches the first log swap at step 16, the
# first frame end with foreground at step 21 and the first merge at step 28.
# The frame tasks fix every frame to 4 x 2 pixels with a beat offered in
# every cycle and any foreground. Their cover task reaches the first log
# swap at step 16, the first merge at step 30, the first frame end with
# foreground at step 31, the first close at step 35 and the first free at
# step 36. Task deep runs the same frames to depth 116, meant to reach past
# the end of two whole frames with merges, outside CI. It has not been
# completed, and its one run was stopped after checking steps 0 to 31. The
# reach task fixes the stimulus to frames of 4 x 2 pixels with one merge
# each.

[tasks]
bmc: default wordlevel
cover
reach
frame_cover
deep

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 70
reach: mode cover
reach: depth 115
frame_cover: mode cover
frame_cover: depth 70
deep: mode bmc
deep: depth 116

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices
reach: smtbmc yices
frame_cover: smtbmc yices
deep: abc bmc3

[script]
# SECDED stand-ins keep the parity trees out of the solver, as nothing is
# injected. Memories become flops so that unread fields drop out.
bmc: read_slang --top usk_label_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=2 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_axi_wr_if.sv usk_beat_if.sv usk_commit_if.sv usk_csr_if.sv usk_done_if.sv usk_eqt_if.sv usk_err_if.sv usk_featop_if.sv usk_free_if.sv usk_gray_if.sv usk_rec_if.sv usk_run_if.sv usk_slot_if.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_ram_banked.sv usk_secded_enc.sv usk_secded_dec.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_lfsr.sv usk_run_enc_pkg.sv usk_run_window.sv usk_run_feature.sv usk_run_accum.sv usk_run_encoder.sv usk_label_pkg.sv usk_label_input.sv usk_label_upper.sv usk_label_window.sv usk_label_decide.sv usk_label_geometry.sv usk_label_step.sv usk_label_sweep.sv usk_label_watch.sv usk_label_retire.sv usk_label_errq.sv usk_label_ops.sv usk_labeler.sv usk_eqt_free.sv usk_eqt_pick.sv usk_eqt_link.sv usk_eqt_root.sv usk_eqt_replay.sv usk_eqt_flatten.sv usk_equiv_table.sv usk_label_track.sv usk_feat_rules.sv usk_eqt_prop.sv usk_label_prop.sv usk_label_fv.sv 
frame_cover: read_slang --top usk_label_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=2 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 -DUSK_FV_FRAME_4X2 usk_pkg.sv usk_axi_wr_if.sv usk_beat_if.sv usk_commit_if.sv usk_csr_if.sv usk_done_if.sv usk_eqt_if.sv usk_err_if.sv usk_featop_if.sv usk_free_if.sv usk_gray_if.sv usk_rec_if.sv usk_run_if.sv usk_slot_if.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_ram_banked.sv usk_secded_enc.sv usk_secded_dec.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_lfsr.sv usk_run_enc_pkg.sv usk_run_window.sv usk_run_feature.sv usk_run_accum.sv usk_run_encoder.sv usk_label_pkg.sv usk_label_input.sv usk_label_upper.sv usk_label_window.sv usk_label_decide.sv usk_label_geometry.sv usk_label_step.sv usk_label_sweep.sv usk_label_watch.sv usk_label_retire.sv usk_label_errq.sv usk_label_ops.sv usk_labeler.sv usk_eqt_free.sv usk_eqt_pick.sv usk_eqt_link.sv usk_eqt_root.sv usk_eqt_replay.sv usk_eqt_flatten.sv usk_equiv_table.sv usk_label_track.sv usk_feat_rules.sv usk_eqt_prop.sv usk_label_prop.sv usk_label_fv.sv 
deep: read_slang --top usk_label_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=2 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 -DUSK_FV_FRAME_4X2 usk_pkg.sv usk_axi_wr_if.sv usk_beat_if.sv usk_commit_if.sv usk_csr_if.sv usk_done_if.sv usk_eqt_if.sv usk_err_if.sv usk_featop_if.sv usk_free_if.sv usk_gray_if.sv usk_rec_if.sv usk_run_if.sv usk_slot_if.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_ram_banked.sv usk_secded_enc.sv usk_secded_dec.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_lfsr.sv usk_run_enc_pkg.sv usk_run_window.sv usk_run_feature.sv usk_run_accum.sv usk_run_encoder.sv usk_label_pkg.sv usk_label_input.sv usk_label_upper.sv usk_label_window.sv usk_label_decide.sv usk_label_geometry.sv usk_label_step.sv usk_label_sweep.sv usk_label_watch.sv usk_label_retire.sv usk_label_errq.sv usk_label_ops.sv usk_labeler.sv usk_eqt_free.sv usk_eqt_pick.sv usk_eqt_link.sv usk_eqt_root.sv usk_eqt_replay.sv usk_eqt_flatten.sv usk_equiv_table.sv usk_label_track.sv usk_feat_rules.sv usk_eqt_prop.sv usk_label_prop.sv usk_label_fv.sv 
cover: read_slang --top usk_label_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=2 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_axi_wr_if.sv usk_beat_if.sv usk_commit_if.sv usk_csr_if.sv usk_done_if.sv usk_eqt_if.sv usk_err_if.sv usk_featop_if.sv usk_free_if.sv usk_gray_if.sv usk_rec_if.sv usk_run_if.sv usk_slot_if.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_ram_banked.sv usk_secded_enc.sv usk_secded_dec.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_lfsr.sv usk_run_enc_pkg.sv usk_run_window.sv usk_run_feature.sv usk_run_accum.sv usk_run_encoder.sv usk_label_pkg.sv usk_label_input.sv usk_label_upper.sv usk_label_window.sv usk_label_decide.sv usk_label_geometry.sv usk_label_step.sv usk_label_sweep.sv usk_label_watch.sv usk_label_retire.sv usk_label_errq.sv usk_label_ops.sv usk_labeler.sv usk_eqt_free.sv usk_eqt_pick.sv usk_eqt_link.sv usk_eqt_root.sv usk_eqt_replay.sv usk_eqt_flatten.sv usk_equiv_table.sv usk_label_track.sv usk_feat_rules.sv usk_eqt_prop.sv usk_label_prop.sv usk_label_fv.sv 
reach: read_slang --top usk_label_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=2 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 -DUSK_FV_REACH usk_pkg.sv usk_axi_wr_if.sv usk_beat_if.sv usk_commit_if.sv usk_csr_if.sv usk_done_if.sv usk_eqt_if.sv usk_err_if.sv usk_featop_if.sv usk_free_if.sv usk_gray_if.sv usk_rec_if.sv usk_run_if.sv usk_slot_if.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_ram_banked.sv usk_secded_enc.sv usk_secded_dec.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_lfsr.sv usk_run_enc_pkg.sv usk_run_window.sv usk_run_feature.sv usk_run_accum.sv usk_run_encoder.sv usk_label_pkg.sv usk_label_input.sv usk_label_upper.sv usk_label_window.sv usk_label_decide.sv usk_label_geometry.sv usk_label_step.sv usk_label_sweep.sv usk_label_watch.sv usk_label_retire.sv usk_label_errq.sv usk_label_ops.sv usk_labeler.sv usk_eqt_free.sv usk_eqt_pick.sv usk_eqt_link.sv usk_eqt_root.sv usk_eqt_replay.sv usk_eqt_flatten.sv usk_equiv_table.sv usk_label_track.sv usk_feat_rules.sv usk_eqt_prop.sv usk_label_prop.sv usk_label_fv.sv 
prep -top usk_label_fv
memory_map
opt -fast

# Shifts are mapped to gates at word level too, so that setundef turns an
# index out of range into a free input, as on the gate-level model.
wordlevel: techmap t:$shiftx
~wordlevel: techmap
~wordlevel: opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/pkg/usk_pkg.sv
rtl/if/usk_axi_wr_if.sv
rtl/if/usk_beat_if.sv
rtl/if/usk_commit_if.sv
rtl/if/usk_csr_if.sv
rtl/if/usk_done_if.sv
rtl/if/usk_eqt_if.sv
rtl/if/usk_err_if.sv
rtl/if/usk_featop_if.sv
rtl/if/usk_free_if.sv
rtl/if/usk_gray_if.sv
rtl/if/usk_rec_if.sv
rtl/if/usk_run_if.sv
rtl/if/usk_slot_if.sv
rtl/prim/usk_ram_sp_macro.sv
rtl/prim/usk_ram_sp.sv
rtl/prim/usk_ram_1r1w_macro.sv
rtl/prim/usk_ram_1r1w.sv
rtl/prim/usk_ram_banked.sv
formal/abstract/usk_secded_enc.sv
formal/abstract/usk_secded_dec.sv
rtl/prim/usk_fifo_flop.sv
rtl/prim/usk_fifo.sv
rtl/prim/usk_skid.sv
rtl/prim/usk_lfsr.sv
rtl/pixel/usk_run_enc_pkg.sv
rtl/pixel/usk_run_window.sv
rtl/pixel/usk_run_feature.sv
rtl/pixel/usk_run_accum.sv
rtl/pixel/usk_run_encoder.sv
rtl/label/usk_label_pkg.sv
rtl/label/usk_label_input.sv
rtl/label/usk_label_upper.sv
rtl/label/usk_label_window.sv
rtl/label/usk_label_decide.sv
rtl/label/usk_label_geometry.sv
rtl/label/usk_label_step.sv
rtl/label/usk_label_sweep.sv
rtl/label/usk_label_watch.sv
rtl/label/usk_label_retire.sv
rtl/label/usk_label_errq.sv
rtl/label/usk_label_ops.sv
rtl/label/usk_labeler.sv
rtl/label/usk_eqt_free.sv
rtl/label/usk_eqt_pick.sv
rtl/label/usk_eqt_link.sv
rtl/label/usk_eqt_root.sv
rtl/label/usk_eqt_replay.sv
rtl/label/usk_eqt_flatten.sv
rtl/label/usk_equiv_table.sv
formal/usk_label_track.sv
formal/usk_feat_rules.sv
formal/usk_eqt_prop.sv
formal/usk_label_prop.sv
formal/usk_label_fv.sv
