rtl/pkg/usk_pkg.sv
rtl/if/usk_beat_if.sv
rtl/if/usk_gray_if.sv
rtl/if/usk_run_if.sv
rtl/if/usk_slot_if.sv
rtl/if/usk_csr_if.sv
-f rtl/prim.f
-f rtl/pixel.f
rtl/chk/usk_fifo_chk.sv
rtl/chk/usk_skid_chk.sv
rtl/chk/usk_prim_bind.sv
rtl/chk/usk_classifier_chk.sv
rtl/chk/usk_run_encoder_chk.sv
rtl/chk/usk_pixel_bind.sv
dv/unit/classifier/usk_classifier_tb.sv
