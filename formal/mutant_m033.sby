# =============================================================================
# mutant_m033.sby : mutant M033 of the table's flatten
# =============================================================================
# Run by formal/mutant_proof.sh, which writes the mutant copy to MUTANT_DIR.
# prove holds the equivalence for any input after a reset, given that no
# merge is logged before the first swap. copy runs the original against the
# mutant copy, bounded, from one common start state with every flop at zero,
# with the SECDED stand-ins to keep the parity trees out of the solver.

[tasks]
prove
cover
copy

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
copy: mode bmc
copy: depth 14

[engines]
prove: smtbmc yices
cover: smtbmc yices
copy: abc bmc3

[script]
prove: read_slang --top usk_mutant_m033_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=16 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_label_pkg.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_secded_enc.sv usk_secded_dec.sv usk_eqt_pick.sv usk_eqt_replay.sv usk_eqt_flatten.sv usk_eqt_flatten_mutant.sv usk_mutant_m033_fv.sv
cover: read_slang --top usk_mutant_m033_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=16 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_label_pkg.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_secded_enc.sv usk_secded_dec.sv usk_eqt_pick.sv usk_eqt_replay.sv usk_eqt_flatten.sv usk_eqt_flatten_mutant.sv usk_mutant_m033_fv.sv
copy: read_slang --top usk_mutant_m033_fv -G COPY=1 -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=16 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_label_pkg.sv usk_ram_sp_macro.sv usk_ram_sp.sv usk_secded_enc_abstract.sv usk_secded_dec_abstract.sv usk_eqt_pick.sv usk_eqt_replay.sv usk_eqt_flatten.sv usk_eqt_flatten_mutant.sv usk_mutant_m033_fv.sv
prep -top usk_mutant_m033_fv
memory_map
opt -fast
techmap
opt -fast
# Out-of-range selects leave undefined constants, taken as zero everywhere
setundef -zero
copy: setundef -zero -init

[files]
rtl/pkg/usk_pkg.sv
rtl/label/usk_label_pkg.sv
rtl/prim/usk_ram_sp_macro.sv
rtl/prim/usk_ram_sp.sv
rtl/prim/usk_secded_enc.sv
rtl/prim/usk_secded_dec.sv
usk_secded_enc_abstract.sv formal/abstract/usk_secded_enc.sv
usk_secded_dec_abstract.sv formal/abstract/usk_secded_dec.sv
rtl/label/usk_eqt_pick.sv
rtl/label/usk_eqt_replay.sv
rtl/label/usk_eqt_flatten.sv
usk_eqt_flatten_mutant.sv $MUTANT_DIR/usk_eqt_flatten_mutant.sv
formal/usk_mutant_m033_fv.sv
