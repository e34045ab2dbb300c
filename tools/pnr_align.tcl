# Port clock follows the block's own clock tree, as the neighbouring units share it
align_virtual_clocks -follow
