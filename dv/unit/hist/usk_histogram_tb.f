rtl/pkg/usk_pkg.sv
rtl/if/usk_featop_if.sv
rtl/if/usk_done_if.sv
rtl/if/usk_rec_if.sv
rtl/if/usk_free_if.sv
rtl/if/usk_slot_if.sv
rtl/if/usk_limg_if.sv
rtl/if/usk_err_if.sv
-f rtl/prim.f
-f rtl/hist.f
-f rtl/feat.f
rtl/chk/usk_fifo_chk.sv
rtl/chk/usk_skid_chk.sv
rtl/chk/usk_prim_bind.sv
rtl/chk/usk_histogram_chk.sv
rtl/chk/usk_hist_bind.sv
rtl/chk/usk_feature_store_chk.sv
rtl/chk/usk_completion_chk.sv
rtl/chk/usk_feat_bind.sv
dv/unit/hist/usk_histogram_tb.sv
-f dv/models/models.f
