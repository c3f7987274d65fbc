# Flow hook after floorplan: the virtual port clock follows the clock tree from here on.
# The setting is kept in the database, so every later step reads it.
align_virtual_clocks -follow
