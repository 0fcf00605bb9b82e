# Port clock alignment for the layout flow
#
# Let the virtual clock of the port delays follow the unit's clock tree, so
# that ports are timed against neighbours on a tree like this one.
align_virtual_clocks -follow
