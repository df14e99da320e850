# =============================================================================
# mutant_m004.sby : mutant M004 of the run encoder
# =============================================================================
# Run by formal/mutant_proof.sh, which writes the mutant copy to MUTANT_DIR.
# prove holds the equivalence, from any start state and for any input.
# copy runs the original against the mutant copy, bounded, from one common
# start state with every flop at zero.

[tasks]
prove
cover
copy

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
copy: mode bmc
copy: depth 14

[engines]
prove: smtbmc yices
cover: smtbmc yices
copy: smtbmc yices

[script]
prove: read_slang --top usk_mutant_m004_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=16 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_beat_if.sv usk_run_if.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_fifo_flop.sv usk_fifo.sv usk_run_enc_pkg.sv usk_run_window.sv usk_run_feature.sv usk_run_accum.sv usk_run_encoder.sv usk_mutant_m004_fv.sv
cover: read_slang --top usk_mutant_m004_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=16 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_beat_if.sv usk_run_if.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_fifo_flop.sv usk_fifo.sv usk_run_enc_pkg.sv usk_run_window.sv usk_run_feature.sv usk_run_accum.sv usk_run_encoder.sv usk_mutant_m004_fv.sv
copy: read_slang --top usk_mutant_m004_copy_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=16 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_beat_if.sv usk_run_if.sv usk_ram_1r1w_macro.sv usk_ram_1r1w.sv usk_fifo_flop.sv usk_fifo.sv usk_run_enc_pkg.sv usk_run_window.sv usk_run_feature.sv usk_run_accum.sv usk_run_encoder.sv usk_run_encoder_mutant.sv usk_mutant_m004_copy_fv.sv
prove: prep -top usk_mutant_m004_fv
cover: prep -top usk_mutant_m004_fv
copy: prep -top usk_mutant_m004_copy_fv
memory_map
opt -fast
techmap
opt -fast
# Out-of-range selects leave undefined constants, taken as zero everywhere
setundef -zero
copy: setundef -zero -init

[files]
rtl/pkg/usk_pkg.sv
rtl/if/usk_beat_if.sv
rtl/if/usk_run_if.sv
rtl/prim/usk_ram_1r1w_macro.sv
rtl/prim/usk_ram_1r1w.sv
rtl/prim/usk_fifo_flop.sv
rtl/prim/usk_fifo.sv
rtl/pixel/usk_run_enc_pkg.sv
rtl/pixel/usk_run_window.sv
rtl/pixel/usk_run_feature.sv
rtl/pixel/usk_run_accum.sv
rtl/pixel/usk_run_encoder.sv
usk_run_encoder_mutant.sv $MUTANT_DIR/usk_run_encoder_mutant.sv
formal/usk_mutant_m004_fv.sv
formal/usk_mutant_m004_copy_fv.sv
