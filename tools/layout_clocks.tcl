# laypnr hook: the virtual clock of the ports follows the clock tree of
# each corner, in that corner's mode (flow/modes.tcl)
each_corner_mode {
  align_virtual_clocks -follow
}
