# Hook after the floorplan: the virtual clock of the unit borders follows the
# clock tree from here on, and the setting is kept in the database.
align_virtual_clocks -follow
