rtl/pkg/usk_pkg.sv
rtl/if/usk_axi_wr_if.sv
rtl/if/usk_axi_rd_if.sv
rtl/if/usk_beat_if.sv
rtl/if/usk_commit_if.sv
rtl/if/usk_csr_if.sv
rtl/if/usk_done_if.sv
rtl/if/usk_eqt_if.sv
rtl/if/usk_err_if.sv
rtl/if/usk_featop_if.sv
rtl/if/usk_free_if.sv
rtl/if/usk_gray_if.sv
rtl/if/usk_limg_if.sv
rtl/if/usk_rec_if.sv
rtl/if/usk_run_if.sv
rtl/if/usk_slot_if.sv
-f rtl/prim.f
-f rtl/ingress.f
-f rtl/morph.f
-f rtl/gray.f
-f rtl/pixel.f
-f rtl/hist.f
-f rtl/label.f
-f rtl/feat.f
-f rtl/dma.f
-f rtl/relabel.f
-f rtl/limg.f
rtl/regs/usk_regs_counter.sv
rtl/regs/usk_regs_cam.sv
rtl/regs/usk_regs.sv
rtl/regs/usk_error_log.sv
rtl/top/usk_top.sv
