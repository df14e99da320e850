rtl/pkg/usk_pkg.sv
rtl/if/usk_run_if.sv
rtl/if/usk_featop_if.sv
rtl/if/usk_err_if.sv
rtl/if/usk_slot_if.sv
rtl/if/usk_eqt_if.sv
rtl/if/usk_free_if.sv
-f rtl/prim.f
-f rtl/label.f
rtl/chk/usk_labeler_chk.sv
rtl/chk/usk_label_errq_chk.sv
rtl/chk/usk_equiv_table_chk.sv
rtl/chk/usk_label_bind.sv
rtl/chk/usk_label_errq_bind.sv
dv/unit/label/tb_label.sv
