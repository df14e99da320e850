rtl/pkg/usk_pkg.sv
-f rtl/prim.f
dv/unit/prim/usk_lfsr_check.sv
dv/unit/prim/usk_lfsr_tb.sv
