rtl/chk/usk_classifier_chk.sv
rtl/chk/usk_completion_chk.sv
rtl/chk/usk_context_chk.sv
rtl/chk/usk_equiv_table_chk.sv
rtl/chk/usk_error_log_chk.sv
rtl/chk/usk_feature_store_chk.sv
rtl/chk/usk_fifo_chk.sv
rtl/chk/usk_ingress_chk.sv
rtl/chk/usk_labeler_chk.sv
rtl/chk/usk_label_errq_chk.sv
rtl/chk/usk_record_dma_chk.sv
rtl/chk/usk_dma_skid_chk.sv
rtl/chk/usk_label_image_chk.sv
rtl/chk/usk_limg_port_chk.sv
rtl/chk/usk_regs_chk.sv
rtl/chk/usk_run_encoder_chk.sv
rtl/chk/usk_skid_chk.sv
rtl/chk/usk_row_window_chk.sv
rtl/chk/usk_gray_stage_chk.sv
rtl/chk/usk_morph_chk.sv
rtl/chk/usk_histogram_chk.sv
rtl/chk/usk_relabel_chk.sv
rtl/chk/usk_context_bind.sv
rtl/chk/usk_feat_bind.sv
rtl/chk/usk_ingress_bind.sv
rtl/chk/usk_label_bind.sv
rtl/chk/usk_label_errq_bind.sv
rtl/chk/usk_pixel_bind.sv
rtl/chk/usk_prim_bind.sv
rtl/chk/usk_record_dma_bind.sv
rtl/chk/usk_label_image_bind.sv
rtl/chk/usk_regs_bind.sv
rtl/chk/usk_gray_morph_bind.sv
rtl/chk/usk_hist_bind.sv
rtl/chk/usk_ram_banked_chk.sv
rtl/chk/usk_ram_banked_bind.sv
rtl/chk/usk_relabel_bind.sv
