# Reset untimed until placed
# The reset input fans out to the reset register of every unit, the APB
# handshake and the output gates, and has no buffer tree before placement,
# so its paths would rule the early timing repairs. Placement
# builds the tree, and flow/placed.tcl times the reset again from the clock
# tree on.
each_corner_mode {
  set_false_path -from [get_ports rst_n]
}
