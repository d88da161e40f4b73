# Port clock on the built tree

# Have the port clock follow the clock tree from the floorplan on. The setting is kept in the
# design database, so every later step and the final timing read it back. The flow's variable
# for it is not read by laypnr when the stock flow calls it, so it is set here.
align_virtual_clocks -follow
