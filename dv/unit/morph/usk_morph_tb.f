rtl/pkg/usk_pkg.sv
rtl/if/usk_beat_if.sv
rtl/if/usk_slot_if.sv
rtl/prim/usk_ram_sp_macro.sv
rtl/prim/usk_ram_sp.sv
rtl/prim/usk_skid.sv
-f rtl/morph.f
-f rtl/gray.f
rtl/chk/usk_row_window_chk.sv
rtl/chk/usk_gray_stage_chk.sv
rtl/chk/usk_morph_chk.sv
rtl/chk/usk_gray_morph_bind.sv
dv/unit/morph/usk_morph_tb.sv
