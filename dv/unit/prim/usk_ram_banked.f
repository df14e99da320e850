rtl/pkg/usk_pkg.sv
-f rtl/prim.f
dv/models/usk_fakeram_model.sv
dv/models/usk_fakeregfile_model.sv
dv/models/fakeram7_64x21.sv
dv/models/fakeram7_64x25.sv
dv/models/fakeram7_64x28.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
rtl/chk/usk_ram_banked_chk.sv
rtl/chk/usk_fifo_chk.sv
rtl/chk/usk_skid_chk.sv
rtl/chk/usk_prim_bind.sv
rtl/chk/usk_ram_banked_bind.sv
dv/unit/prim/usk_ram_banked_check.sv
dv/unit/prim/usk_ram_banked_tb.sv
