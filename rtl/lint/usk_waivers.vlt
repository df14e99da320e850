`verilator_config
// =============================================================================
// usk_waivers.vlt : lint waivers, each with its reason
// =============================================================================

// Interfaces carry clk and rst_n for the checkers bound to them; the modports
// used by the RTL do not read them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv" -match "*'rst_n'*"

// The package also holds constants that only software and the testbench use
// (register offsets, response codes, memory numbers).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/usk_pkg.sv"

// Builds without the label image read none of its events, and the top level
// ties their ready inputs high.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/usk_limg_if.sv"
