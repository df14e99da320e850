# =============================================================================
# pnr_hooks.tcl : laypnr commands between steps of the flow
# =============================================================================

# Port delays refer to the virtual clock clk_io. From here on its source
# latency follows the block's own clock tree, and write_sdc keeps the value,
# so the sign-off timing sees it too.
align_virtual_clocks -follow
