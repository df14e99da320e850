# =============================================================================
# signoff.tcl : routing and corner slack figures of a finished layout
# =============================================================================
# Runs as the flow's RUN_SCRIPT, so that the flow's settings and corners apply.
# Writes $(REPORTS_DIR)/signoff.txt, one figure a line.

source $::env(SCRIPTS_DIR)/load.tcl

# A layout with shorts left gets no extraction, so its wires are estimated
# from the routed design instead, and the summary says so.
set results $::env(RESULTS_DIR)
if {[file exists $results/6_final.spef]} {
  load_design 6_final.odb 6_final.sdc
  set parasitics extracted
} else {
  load_design 5_route.odb 5_route.sdc
  set parasitics estimated
}

# Corner modes and port clocks, as in the layout steps
source_step_tcl PRE SIGNOFF
foreach mode [get_modes] {
  set_mode [get_name $mode]
  set_propagated_clock [get_clocks clk]
}
set_mode slow
if {$parasitics eq "extracted"} {
  read_spef $results/6_final.spef
} else {
  estimate_parasitics -placement
}

set block [ord::get_db_block]

# =============================================================================
# Cells and macros
# =============================================================================
# Area is that of the cells and macros, without fill and taps, in um^2.
set cells  0
set macros 0
set area   0.0
set dbu    [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set size   [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set area [expr {$area + $size}]
  } elseif {[$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
    set area [expr {$area + $size}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]

# =============================================================================
# Signal nets without wire
# =============================================================================
# A net with fewer than two pins needs no wire, and the grid nets are special.
set signal_nets 0
set unrouted    0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# =============================================================================
# Router violations
# =============================================================================
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set violations 0
if {[file exists $drc_report]} {
  set channel [open $drc_report r]
  foreach line [split [read $channel] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr violations
    }
  }
  close $channel
}

# =============================================================================
# Slack at each corner
# =============================================================================
set summary [open $::env(REPORTS_DIR)/signoff.txt w]
puts $summary [format "%-16s %s" design $::env(DESIGN_NAME)]
puts $summary [format "%-16s %d" cells $cells]
puts $summary [format "%-16s %d" macros $macros]
puts $summary [format "%-16s %.1f" area_um2 $area]
puts $summary [format "%-16s %.1f" die_um2 $die_area]
puts $summary [format "%-16s %d" signal_nets $signal_nets]
puts $summary [format "%-16s %d" unrouted_nets $unrouted]
puts $summary [format "%-16s %d" route_drc $violations]
puts $summary [format "%-16s %s" parasitics $parasitics]
foreach corner {WC BC} {
  foreach {name min_max} {setup -max hold -min} {
    set slack [worst_slack $min_max -corner $corner]
    set total [total_negative_slack $min_max -corner $corner]
    puts $summary [format "%-16s %.1f" "${name}_ws_$corner" $slack]
    puts $summary [format "%-16s %.1f" "${name}_tns_$corner" $total]
  }
}
close $summary

foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -format end -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format end -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}
