# Layout hook after floorplan: the port clock follows the clock tree from here on
align_virtual_clocks -follow
