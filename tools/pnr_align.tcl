# Flow hook: the port clock follows the clock tree's arrival at the registers from here on
align_virtual_clocks -follow
