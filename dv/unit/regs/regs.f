rtl/pkg/usk_pkg.sv
rtl/if/usk_csr_if.sv
rtl/if/usk_err_if.sv
rtl/regs/usk_regs_counter.sv
rtl/regs/usk_regs_cam.sv
rtl/regs/usk_regs.sv
rtl/regs/usk_error_log.sv
rtl/chk/usk_regs_chk.sv
rtl/chk/usk_error_log_chk.sv
rtl/chk/usk_regs_bind.sv
dv/unit/regs/tb_csr_device.sv
dv/unit/regs/tb_usk_regs.sv
