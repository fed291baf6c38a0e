# Flow hook: the virtual port clock follows the unit's clock tree at every later step
align_virtual_clocks -follow
