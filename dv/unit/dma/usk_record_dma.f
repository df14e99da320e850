rtl/pkg/usk_pkg.sv
rtl/if/usk_rec_if.sv
rtl/if/usk_axi_wr_if.sv
rtl/if/usk_slot_if.sv
rtl/if/usk_err_if.sv
rtl/prim/usk_fifo_flop.sv
rtl/prim/usk_fifo.sv
rtl/prim/usk_skid.sv
-f rtl/dma.f
rtl/chk/usk_fifo_chk.sv
rtl/chk/usk_skid_chk.sv
rtl/chk/usk_prim_bind.sv
rtl/chk/usk_record_dma_chk.sv
rtl/chk/usk_dma_skid_chk.sv
rtl/chk/usk_record_dma_bind.sv
dv/unit/dma/usk_record_dma_tb.sv
