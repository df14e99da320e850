rtl/feat/usk_feat_pkg.sv
rtl/feat/usk_feat_burst.sv
rtl/feat/usk_feat_delta.sv
rtl/feat/usk_feat_dispatch.sv
rtl/feat/usk_feat_sched.sv
rtl/feat/usk_feat_banks.sv
rtl/feat/usk_feat_apply.sv
rtl/feat/usk_feat_acc.sv
rtl/feat/usk_feat_retire.sv
rtl/feat/usk_feature_store.sv
rtl/feat/usk_comp_format.sv
rtl/feat/usk_completion.sv
