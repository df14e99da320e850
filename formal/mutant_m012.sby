# =============================================================================
# mutant_m012.sby : mutant M012 of the record DMA
# =============================================================================
# Run by formal/mutant_proof.sh, which writes the mutant copy to MUTANT_DIR.
# issue runs the mutant copy beside the original issue unit and the write
# arbiter, with the ring reserving only with room. ring proves that the record
# DMA gives the issue unit exactly those surroundings. Both are full proofs.

[tasks]
issue
ring
cover

[options]
issue: mode prove
issue: depth 3
ring: mode prove
ring: depth 2
cover: mode cover
cover: depth 24

[engines]
issue: smtbmc yices
ring: smtbmc yices
cover: smtbmc yices

[script]
issue: read_slang --top usk_mutant_m012_fv -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_ram_1r1w.sv usk_dma_issue.sv usk_dma_arb.sv usk_dma_issue_mutant.sv usk_mutant_m012_fv.sv
cover: read_slang --top usk_mutant_m012_fv -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_ram_1r1w.sv usk_dma_issue.sv usk_dma_arb.sv usk_dma_issue_mutant.sv usk_mutant_m012_fv.sv
ring: read_slang --top usk_mutant_m012_ring_fv -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_rec_if.sv usk_axi_wr_if.sv usk_slot_if.sv usk_err_if.sv usk_fifo_flop.sv usk_fifo.sv usk_skid.sv usk_ram_1r1w.sv usk_dma_ring.sv usk_dma_issue.sv usk_dma_skid.sv usk_dma_arb.sv usk_dma_resp.sv usk_dma_err.sv usk_record_dma.sv usk_mutant_m012_ring_fv.sv
issue: prep -top usk_mutant_m012_fv
cover: prep -top usk_mutant_m012_fv
ring: prep -top usk_mutant_m012_ring_fv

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
usk_dma_issue_mutant.sv $MUTANT_DIR/usk_dma_issue_mutant.sv
formal/usk_mutant_m012_fv.sv
formal/usk_mutant_m012_ring_fv.sv
