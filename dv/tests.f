-f rtl/usk.f
-f rtl/usk_chk.f
-f dv/tb/tb.f
dv/tb/usk_tb_encoder_probe.sv
dv/tb/usk_tb_label_probe.sv
