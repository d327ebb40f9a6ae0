# Flow hook: port delays follow the clock tree

align_virtual_clocks -follow
