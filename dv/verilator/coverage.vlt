`verilator_config
// =============================================================================
// coverage.vlt : sources left out of line and branch coverage
// =============================================================================

// Testbench, models and checkers
coverage_off -file "dv/*"
coverage_off -file "rtl/chk/*"
