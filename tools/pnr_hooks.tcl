# =============================================================================
# pnr_hooks.tcl : laypnr commands between steps of the flow
# =============================================================================

# Each corner gets a timing mode of its own (syn/pnr/modes.tcl), and the port
# delays of syn/usk_top.sdc refer to the virtual clock clk_io. From here on its
# source latency in each mode follows the block's own clock tree at that
# mode's corner, and write_sdc keeps the value of the slow mode.
source [file join [file dirname $::env(DESIGN_CONFIG)] modes.tcl]
usk_corner_modes

foreach mode [get_modes] {
  set_mode [get_name $mode]
  align_virtual_clocks -follow
}
set_mode slow
