# Flow hook after the floorplan: the port delays follow this block's tree
align_virtual_clocks -follow
