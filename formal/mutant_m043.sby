# =============================================================================
# mutant_m043.sby : mutant M043 of the relabel job queue
# =============================================================================
# Run by formal/mutant_proof.sh, which writes the mutant copy to MUTANT_DIR.
# prove holds the mutant's wanted flags against the original's at every
# stage that carries a publication, for any input and any start state in
# which they agree. copy runs the original against the mutant copy, bounded,
# from one common start state with every flop at zero.

[tasks]
prove
cover
copy

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
copy: mode bmc
copy: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices
copy: abc bmc3

[script]
prove: read_slang --top usk_mutant_m043_fv -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 usk_pkg.sv usk_ingress_pkg.sv usk_relabel_pkg.sv usk_slot_if.sv usk_rec_if.sv usk_relabel_queue.sv usk_mutant_m043_fv.sv
cover: read_slang --top usk_mutant_m043_fv -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 usk_pkg.sv usk_ingress_pkg.sv usk_relabel_pkg.sv usk_slot_if.sv usk_rec_if.sv usk_relabel_queue.sv usk_mutant_m043_fv.sv
copy: read_slang --top usk_mutant_m043_fv -G COPY=1 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 usk_pkg.sv usk_ingress_pkg.sv usk_relabel_pkg.sv usk_slot_if.sv usk_rec_if.sv usk_relabel_queue.sv usk_relabel_queue_mutant.sv usk_mutant_m043_fv.sv
prep -top usk_mutant_m043_fv
memory_map
opt -fast
# Out-of-range selects leave undefined constants, taken as zero everywhere
setundef -zero
copy: setundef -zero -init

[files]
rtl/pkg/usk_pkg.sv
rtl/ingress/usk_ingress_pkg.sv
rtl/relabel/usk_relabel_pkg.sv
rtl/if/usk_slot_if.sv
rtl/if/usk_rec_if.sv
rtl/relabel/usk_relabel_queue.sv
usk_relabel_queue_mutant.sv $MUTANT_DIR/usk_relabel_queue_mutant.sv
formal/usk_mutant_m043_fv.sv
