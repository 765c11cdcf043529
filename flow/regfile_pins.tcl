# Keep vias off the pin edge of the 128x64 register file
# Its M4 pins end 24 nm short of its own M4 power stripes, so a via on or
# beside a pin puts metal next to a stripe. An M5 keep-out over the pin edge
# leaves the router only straight M4 wires into those pins.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]
set reach [expr { round($::env(REGFILE_PIN_KEEPOUT) * $dbu) }]

foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] ne "fakeregfile_128x64" } {
    continue
  }
  set box [$inst getBBox]
  set orient [$inst getOrient]
  if { $orient in { R0 MX } } {
    set edge [$box xMin]
  } elseif { $orient in { MY R180 } } {
    set edge [$box xMax]
  } else {
    error "regfile_pins: [$inst getName] is turned to $orient, its pins are not on a side edge"
  }
  foreach layer_name $::env(REGFILE_PIN_KEEPOUT_LAYERS) {
    odb::dbObstruction_create $block [$tech findLayer $layer_name] \
      [expr { $edge - $reach }] [$box yMin] [expr { $edge + $reach }] [$box yMax]
  }
}
