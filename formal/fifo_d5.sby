# =============================================================================
# fifo_d5.sby : usk_fifo at depth 5, full proof
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top usk_fifo_fv -G WIDTH=3 -G DEPTH=5 usk_pkg.sv usk_fifo_flop.sv usk_fifo.sv usk_ram_1r1w.sv usk_fifo_track.sv usk_fifo_prop.sv usk_fifo_fv.sv
prep -top usk_fifo_fv

[files]
rtl/pkg/usk_pkg.sv
rtl/prim/usk_fifo_flop.sv
rtl/prim/usk_fifo.sv
rtl/prim/usk_ram_1r1w.sv
formal/usk_fifo_track.sv
formal/usk_fifo_prop.sv
formal/usk_fifo_fv.sv
