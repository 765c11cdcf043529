# A timing mode for each corner
# The virtual clock of the ports follows the clock tree, and within one mode
# it has one latency for every corner. With both corners in one mode an
# output would be held at BC against the late edge of the WC tree and timed
# at WC against the early edge of the BC tree, a window that no neighbour
# on the same die sees. So each corner is timed in a mode of its own, from
# the constraints that load_design has just read, and the ports of each
# follow that corner's own tree. define_corners has already put both
# corners into the first mode. That mode is emptied here, so its two scenes
# keep no clock and time nothing.
set constraints [file join $::env(RESULTS_DIR) $sdc_file]
set_mode corners
foreach corner $::env(CORNERS) {
  read_sdc -mode $corner $constraints
  define_scene $corner -mode $corner -liberty $::env([string toupper $corner]_LIB_FILES)
}
set_mode [lindex $::env(CORNERS) 0]

# Runs a constraint command in the mode of every corner
proc each_corner_mode { body } {
  foreach corner $::env(CORNERS) {
    set_mode $corner
    uplevel 1 $body
  }
  set_mode [lindex $::env(CORNERS) 0]
}

source $::env(PLATFORM_DIR)/setRC.tcl
