# laypnr hook: the virtual clock of the ports follows the clock tree
align_virtual_clocks -follow
