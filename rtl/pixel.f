rtl/pixel/usk_run_enc_pkg.sv
rtl/pixel/usk_classifier.sv
rtl/pixel/usk_run_window.sv
rtl/pixel/usk_run_feature.sv
rtl/pixel/usk_run_accum.sv
rtl/pixel/usk_run_encoder.sv
