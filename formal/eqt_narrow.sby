# =============================================================================
# eqt_narrow.sby : table alone, one lane of each kind, deeper bound
# =============================================================================

[tasks]
bmc: default
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
# SECDED stand-ins keep the parity trees out of the solver, as nothing is
# injected. The RAM stand-ins behave as the wrappers' register arrays.
# Memories become flops so that unread fields drop out. The induction's
# helper invariants are left to eqt.sby.
read_slang --top usk_eqt_fv -G NARROW=1 -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=4 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_eqt_if.sv usk_free_if.sv usk_ram_sp.sv usk_ram_1r1w.sv usk_ram_banked.sv usk_secded_enc.sv usk_secded_dec.sv usk_lfsr.sv usk_label_pkg.sv usk_eqt_free.sv usk_eqt_pick.sv usk_eqt_link.sv usk_eqt_root.sv usk_eqt_replay.sv usk_eqt_flatten.sv usk_equiv_table.sv usk_label_track.sv usk_eqt_copy_track.sv usk_eqt_prop.sv usk_eqt_fv.sv
prep -top usk_eqt_fv
chformal -assert -remove c:*h_free* c:*h_log* c:*h_link* c:*h_copy* c:*p_release_old c:*_watch c:*h_forest* c:*h_word* c:*h_flat* c:*h_lookup* c:*p_flat_live c:*p_flat_word c:*p_copy_read
memory_map
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/pkg/usk_pkg.sv
rtl/if/usk_eqt_if.sv
rtl/if/usk_free_if.sv
formal/abstract/usk_ram_sp.sv
formal/abstract/usk_ram_1r1w.sv
rtl/prim/usk_ram_banked.sv
formal/abstract/usk_secded_enc.sv
formal/abstract/usk_secded_dec.sv
rtl/prim/usk_lfsr.sv
rtl/label/usk_label_pkg.sv
rtl/label/usk_eqt_free.sv
rtl/label/usk_eqt_pick.sv
rtl/label/usk_eqt_link.sv
rtl/label/usk_eqt_root.sv
rtl/label/usk_eqt_replay.sv
rtl/label/usk_eqt_flatten.sv
rtl/label/usk_equiv_table.sv
formal/usk_label_track.sv
formal/usk_eqt_copy_track.sv
formal/usk_eqt_prop.sv
formal/usk_eqt_fv.sv
