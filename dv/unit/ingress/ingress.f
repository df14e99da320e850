rtl/pkg/usk_pkg.sv
rtl/if/usk_beat_if.sv
rtl/if/usk_commit_if.sv
rtl/if/usk_slot_if.sv
rtl/if/usk_csr_if.sv
rtl/if/usk_err_if.sv
-f rtl/prim.f
-f rtl/ingress.f
rtl/chk/usk_fifo_chk.sv
rtl/chk/usk_skid_chk.sv
rtl/chk/usk_prim_bind.sv
rtl/chk/usk_ingress_chk.sv
rtl/chk/usk_context_chk.sv
rtl/chk/usk_ingress_bind.sv
rtl/chk/usk_context_bind.sv
dv/unit/ingress/usk_ingress_tb.sv
