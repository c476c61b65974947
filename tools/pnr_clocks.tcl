# Port clock of the layout steps

# Align the virtual port clock with the clock tree; the design keeps it, so
# every later step and its written constraints follow the tree
align_virtual_clocks -follow
