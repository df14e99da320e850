-f dv/models/models.f
dv/gls/usk_gls_reset_tb.sv
