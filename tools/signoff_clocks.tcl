# Port clock of the sign-off run

# Stop the alignment that layout keeps in the design, so that the sign-off
# script sets the port clock of each corner itself
align_virtual_clocks -stop
