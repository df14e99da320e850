rtl/pkg/usk_pkg.sv
rtl/if/usk_done_if.sv
rtl/if/usk_limg_if.sv
-f rtl/prim.f
rtl/feat/usk_feat_pkg.sv
rtl/feat/usk_feat_retire.sv
rtl/chk/usk_fifo_chk.sv
rtl/chk/usk_skid_chk.sv
rtl/chk/usk_prim_bind.sv
dv/unit/feat/tb_feat_retire.sv
-f dv/models/models.f
