rtl/label/usk_label_pkg.sv
rtl/label/usk_label_input.sv
rtl/label/usk_label_upper.sv
rtl/label/usk_label_window.sv
rtl/label/usk_label_decide.sv
rtl/label/usk_label_geometry.sv
rtl/label/usk_label_step.sv
rtl/label/usk_label_sweep.sv
rtl/label/usk_label_retire.sv
rtl/label/usk_label_errq.sv
rtl/label/usk_label_ops.sv
rtl/label/usk_labeler.sv
rtl/label/usk_eqt_free.sv
rtl/label/usk_eqt_pick.sv
rtl/label/usk_eqt_link.sv
rtl/label/usk_eqt_root.sv
rtl/label/usk_eqt_replay.sv
rtl/label/usk_eqt_flatten.sv
rtl/label/usk_equiv_table.sv
rtl/label/usk_label_watch.sv
