rtl/pkg/usk_pkg.sv
-f rtl/prim.f
dv/unit/prim/usk_secded_check.sv
dv/unit/prim/usk_secded_tb.sv
