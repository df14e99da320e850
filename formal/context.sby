# =============================================================================
# context.sby : usk_context slot ownership, full proof
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top usk_context_fv -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_csr_if.sv usk_commit_if.sv usk_slot_if.sv usk_ram_1r1w.sv usk_context.sv usk_context_track.sv usk_context_prop.sv usk_context_fv.sv
prep -top usk_context_fv

[files]
rtl/pkg/usk_pkg.sv
rtl/if/usk_csr_if.sv
rtl/if/usk_commit_if.sv
rtl/if/usk_slot_if.sv
rtl/prim/usk_ram_1r1w.sv
rtl/ctx/usk_context.sv
formal/usk_context_track.sv
formal/usk_context_prop.sv
formal/usk_context_fv.sv
