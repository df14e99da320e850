-f dv/core/core.f
formal/usk_feat_rules.sv
dv/core/tb_core_rules.sv
