+define+USK_GRAY_STAGE=0+USK_MORPH=0+USK_GRAY_STATS=0+USK_LABEL_IMAGE=0
rtl/pkg/usk_pkg.sv
rtl/if/usk_run_if.sv
rtl/if/usk_featop_if.sv
rtl/if/usk_eqt_if.sv
rtl/if/usk_err_if.sv
rtl/if/usk_done_if.sv
rtl/if/usk_rec_if.sv
rtl/if/usk_free_if.sv
rtl/if/usk_slot_if.sv
rtl/if/usk_limg_if.sv
-f rtl/prim.f
-f rtl/label.f
-f rtl/feat.f
rtl/chk/usk_fifo_chk.sv
rtl/chk/usk_skid_chk.sv
rtl/chk/usk_prim_bind.sv
rtl/chk/usk_ram_banked_chk.sv
rtl/chk/usk_ram_banked_bind.sv
rtl/chk/usk_labeler_chk.sv
rtl/chk/usk_label_errq_chk.sv
rtl/chk/usk_equiv_table_chk.sv
rtl/chk/usk_label_bind.sv
rtl/chk/usk_label_errq_bind.sv
rtl/chk/usk_feature_store_chk.sv
rtl/chk/usk_completion_chk.sv
rtl/chk/usk_feat_bind.sv
dv/core/core_model_pkg.sv
dv/core/tb_core.sv
