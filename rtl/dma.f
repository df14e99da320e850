rtl/dma/usk_dma_ring.sv
rtl/dma/usk_dma_issue.sv
rtl/dma/usk_dma_skid.sv
rtl/dma/usk_dma_arb.sv
rtl/dma/usk_dma_resp.sv
rtl/dma/usk_dma_err.sv
rtl/dma/usk_record_dma.sv
