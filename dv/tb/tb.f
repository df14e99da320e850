+incdir+dv/tb
dv/model/usk_ref_pkg.sv
dv/tb/usk_tb_pkg.sv
dv/tb/usk_tb_camera.sv
dv/tb/usk_tb_apb.sv
dv/tb/usk_tb_axi_mem.sv
dv/tb/tb_usk.sv
dv/tb/usk_tb_cover.sv
