# =============================================================================
# modes.tcl : one timing mode for each corner
# =============================================================================
# The flow scripts define both corners in one mode, where a virtual clock has
# a single latency for both. Each corner is therefore moved into a mode of its
# own, with a copy of the constraints that the step has just read, so that
# port paths at each corner are timed against that corner's own clock tree.
# It runs after the design and constraints are loaded, once a step.

proc usk_corner_modes {} {
  if {[llength [get_modes]] > 1} {
    return
  }

  # Constraints of the step
  set copy [file join $::env(OBJECTS_DIR) corner_modes.sdc]
  write_sdc $copy

  # Fast libraries while the default scene is the only one
  foreach lib $::env(BC_LIB_FILES) {
    read_liberty $lib
  }

  # Slow corner, in place of the default mode and scene
  set_mode slow
  define_scene WC -mode slow -liberty $::env(WC_LIB_FILES)
  read_sdc -mode slow $copy

  # Fast corner
  set_mode fast
  define_scene BC -mode fast -liberty $::env(BC_LIB_FILES)
  read_sdc -mode fast $copy

  set_mode slow
  source $::env(PLATFORM_DIR)/setRC.tcl

  # The flow's power reports need a corner name once there are two.
  set ::env(CORNERS) {WC BC}
}
