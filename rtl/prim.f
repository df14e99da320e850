rtl/prim/usk_ram_sp_macro.sv
rtl/prim/usk_ram_sp.sv
rtl/prim/usk_ram_1r1w_macro.sv
rtl/prim/usk_ram_1r1w.sv
rtl/prim/usk_ram_banked.sv
rtl/prim/usk_secded_enc.sv
rtl/prim/usk_secded_dec.sv
rtl/prim/usk_fifo_flop.sv
rtl/prim/usk_fifo.sv
rtl/prim/usk_skid.sv
rtl/prim/usk_lfsr.sv
