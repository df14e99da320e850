# =============================================================================
# synth.tcl : gatesyn synthesis of one block for ASAP7
# =============================================================================
# Run as: gatesyn tools/synth.tcl -top T -out DIR -sdc FILE -lib LIB..
#         [-define NAME].. [-threads N] [-effort E] [-stages] [-keep MODULE]..
#         [-f LIST].. [FILE]..

# =============================================================================
# Arguments
# =============================================================================
set top     ""
set out_dir ""
set sdc     ""
set threads 1
set effort  medium
set stages  0
set defines {}
set libs    {}
set sources {}
set keep    {}

# Expand a file list: one word a line, -f for a nested list, // and # comments
proc read_list {path} {
  set words {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend words {*}[read_list $nested]
    } else {
      lappend words $line
    }
  }
  return $words
}

for {set index 0} {$index < [llength $argv]} {incr index} {
  set word [lindex $argv $index]
  switch -- $word {
    -top     { set top     [lindex $argv [incr index]] }
    -out     { set out_dir [lindex $argv [incr index]] }
    -sdc     { set sdc     [lindex $argv [incr index]] }
    -threads { set threads [lindex $argv [incr index]] }
    -effort  { set effort  [lindex $argv [incr index]] }
    -define  { lappend defines [lindex $argv [incr index]] }
    -lib     { lappend libs    [lindex $argv [incr index]] }
    -f       { lappend sources {*}[read_list [lindex $argv [incr index]]] }
    -keep    { lappend keep    [lindex $argv [incr index]] }
    -stages  { set stages 1 }
    default  { lappend sources $word }
  }
}

if {$top eq "" || $out_dir eq "" || $sdc eq "" || ![llength $libs] || ![llength $sources]} {
  puts stderr "synth.tcl: -top, -out, -sdc, -lib and sources are required"
  exit 1
}
file mkdir $out_dir

# =============================================================================
# Libraries and wires of ASAP7
# =============================================================================
# Standard cells come first on the command line, because the first library
# sets the time unit (ps). A macro's LEF lies beside the platform's cell LEF.
set platform $::env(FLOW_HOME)/platforms/asap7

read_liberty {*}$libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $libs {
  set lef $platform/lef/[file rootname [file tail $lib]].lef
  if {[file exists $lef]} {
    read_lef $lef
  }
}
flow_source $platform/setRC.tcl

# =============================================================================
# Design
# =============================================================================
set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
# Kept modules keep the ports of their text, and no logic crosses them, so
# that each can be proved against its own RTL.
if {[llength $keep]} {
  set_keep_hierarchy -ports $keep
}
read_rtl {*}$rtl_options {*}$sources

# Registers hold the value of the source so that netlists can be proved
# against the RTL, and reset gates keep gate-level runs from X clean.
set_reset_inputs rst_n
set_reset_gates -where_needed
set_design_rules -same_polarity
set_thread_count $threads

read_sdc $sdc

# =============================================================================
# Build and reports
# =============================================================================
if {$stages} {
  synthesize -effort $effort -stages $out_dir/stages
} else {
  synthesize -effort $effort
}

write_netlist $out_dir/$top.v
report_results                   > $out_dir/results.txt
report_cell_usage                > $out_dir/cells.txt
report_memories                  > $out_dir/memories.txt
report_estimate -path_count 4    > $out_dir/estimate.txt
report_check_types -violators    > $out_dir/design_rules.txt

# Ideal clocks and unbuffered nets, so far slower than the estimate on wide nets
report_checks -path_count 3      > $out_dir/checks.txt

# =============================================================================
# Worst paths of the estimate
# =============================================================================
# The estimate lists the four latest paths of each kind (register or port to
# register or port), so the three worst overall are among them.
proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

set paths {}
set block {}
foreach line [split [read_text $out_dir/estimate.txt] "\n"] {
  if {[string match "Path from *" $line]} {
    if {[llength $block]} {
      lappend paths $block
    }
    set block [list $line]
  } elseif {[llength $block] && [string trim $line] ne ""} {
    lappend block $line
  } elseif {[llength $block]} {
    lappend paths $block
    set block {}
  }
}
if {[llength $block]} {
  lappend paths $block
}

set ranked {}
foreach path $paths {
  regexp {slack (\S+)$} [lindex $path 0] -> slack
  # Cells after the launching register or input, without the header line
  set depth [expr {[llength $path] - 3}]
  lappend ranked [list $slack $depth $path]
}
set ranked [lsort -real -index 0 $ranked]

set worst [open $out_dir/paths.txt w]
foreach entry [lrange $ranked 0 2] {
  lassign $entry slack depth path
  puts $worst "depth $depth"
  puts $worst [join $path "\n"]
  puts $worst ""
}
close $worst

# =============================================================================
# Summary
# =============================================================================
set results [read_text $out_dir/results.txt]
set figures {}
foreach name {cells registers area} {
  if {![regexp -line "^$name (\\S+)" $results -> value]} {
    set value "?"
  }
  dict set figures $name $value
}

set macro_count 0
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    incr macro_count
  }
}

set summary [open $out_dir/summary.txt w]
puts $summary [format "%-14s %s" top $top]
foreach name {cells registers area} {
  puts $summary [format "%-14s %s" $name [dict get $figures $name]]
}
puts $summary [format "%-14s %d" macros $macro_count]
if {[llength $ranked]} {
  lassign [lindex $ranked 0] slack depth path
  regexp {^Path from (\S+) to (\S+):} [lindex $path 0] -> start end
  puts $summary [format "%-14s %.1f" wns $slack]
  puts $summary [format "%-14s %s" worst_start $start]
  puts $summary [format "%-14s %s" worst_end $end]
  puts $summary [format "%-14s %d" worst_depth $depth]
}
puts $summary [format "%-14s %.1f" wns_unrepaired [worst_slack -max]]
close $summary
