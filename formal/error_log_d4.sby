# =============================================================================
# error_log_d4.sby : usk_error_log at depth 4, full proof
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top usk_error_log_fv -G DEPTH=4 usk_pkg.sv usk_err_if.sv usk_error_log.sv usk_error_log_track.sv usk_error_log_prop.sv usk_error_log_fv.sv
prep -top usk_error_log_fv

[files]
rtl/pkg/usk_pkg.sv
rtl/if/usk_err_if.sv
rtl/regs/usk_error_log.sv
formal/usk_error_log_track.sv
formal/usk_error_log_prop.sv
formal/usk_error_log_fv.sv
