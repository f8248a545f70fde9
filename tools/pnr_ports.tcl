# laypnr hook after the floorplan: the virtual clock of the port delays
# follows the clock tree from here on (kept in the database).
align_virtual_clocks -follow
