# Reset timed again once its buffer tree is placed
unset_path_exceptions -from [get_ports rst_n]
