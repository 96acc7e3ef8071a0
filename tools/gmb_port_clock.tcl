# Flow hook after the floorplan: the virtual port clock follows the unit's
# clock tree from here on, and the setting is kept in the design database.
align_virtual_clocks -follow
