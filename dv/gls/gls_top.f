rtl/pkg/usk_pkg.sv
-f dv/models/models.f
-f dv/tb/tb.f
