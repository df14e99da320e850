-f rtl/usk.f
-f rtl/usk_chk.f
formal/usk_fifo_track.sv
formal/usk_fifo_formal_chk.sv
formal/usk_error_log_track.sv
formal/usk_error_log_formal_chk.sv
formal/usk_context_track.sv
formal/usk_context_formal_chk.sv
formal/usk_record_dma_track.sv
formal/usk_record_dma_formal_chk.sv
formal/usk_feat_rules.sv
formal/usk_feat_track.sv
formal/usk_feat_formal_chk.sv
formal/usk_label_track.sv
formal/usk_label_formal_chk.sv
formal/usk_eqt_free_formal_chk.sv
formal/usk_eqt_log_formal_chk.sv
formal/usk_eqt_copy_track.sv
formal/usk_eqt_link_formal_chk.sv
formal/usk_eqt_root_formal_chk.sv
formal/usk_eqt_flat_formal_chk.sv
formal/usk_eqt_lookup_formal_chk.sv
rtl/chk/usk_formal_bind.sv
-f dv/tb/tb.f
dv/tb/usk_tb_encoder_probe.sv
dv/tb/usk_tb_label_probe.sv
