# =============================================================================
# record_dma.sby : usk_record_dma ring head and release, bounded
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top usk_record_dma_fv -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_rec_if.sv usk_axi_wr_if.sv usk_slot_if.sv usk_err_if.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_ram_1r1w.sv usk_dma_ring.sv usk_dma_issue.sv usk_dma_skid.sv usk_dma_arb.sv usk_dma_resp.sv usk_dma_err.sv usk_record_dma.sv usk_record_dma_track.sv usk_record_dma_prop.sv usk_record_dma_fv.sv
prep -top usk_record_dma_fv

[files]
rtl/pkg/usk_pkg.sv
rtl/if/usk_rec_if.sv
rtl/if/usk_axi_wr_if.sv
rtl/if/usk_slot_if.sv
rtl/if/usk_err_if.sv
rtl/prim/usk_fifo_flop.sv
rtl/prim/usk_fifo.sv
rtl/prim/usk_skid.sv
rtl/prim/usk_ram_1r1w.sv
rtl/dma/usk_dma_ring.sv
rtl/dma/usk_dma_issue.sv
rtl/dma/usk_dma_skid.sv
rtl/dma/usk_dma_arb.sv
rtl/dma/usk_dma_resp.sv
rtl/dma/usk_dma_err.sv
rtl/dma/usk_record_dma.sv
formal/usk_record_dma_track.sv
formal/usk_record_dma_prop.sv
formal/usk_record_dma_fv.sv
