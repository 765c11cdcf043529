# Reset timed again once its buffer tree is placed
each_corner_mode {
  unset_path_exceptions -from [get_ports rst_n]
}
