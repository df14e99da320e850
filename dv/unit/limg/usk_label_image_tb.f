rtl/pkg/usk_pkg.sv
rtl/if/usk_limg_if.sv
rtl/if/usk_rec_if.sv
rtl/if/usk_axi_wr_if.sv
rtl/if/usk_slot_if.sv
rtl/if/usk_err_if.sv
-f rtl/prim.f
rtl/ingress/usk_ingress_pkg.sv
rtl/relabel/usk_relabel_pkg.sv
-f rtl/dma.f
-f rtl/limg.f
-f dv/models/models.f
rtl/chk/usk_fifo_chk.sv
rtl/chk/usk_skid_chk.sv
rtl/chk/usk_prim_bind.sv
rtl/chk/usk_record_dma_chk.sv
rtl/chk/usk_dma_skid_chk.sv
rtl/chk/usk_record_dma_bind.sv
rtl/chk/usk_label_image_chk.sv
rtl/chk/usk_limg_port_chk.sv
rtl/chk/usk_label_image_bind.sv
dv/unit/limg/usk_label_image_tb.sv
