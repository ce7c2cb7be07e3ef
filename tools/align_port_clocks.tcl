# ============================================================================
# align_port_clocks.tcl : port clock follows the clock tree
# ============================================================================

# The flow's POST_FLOORPLAN_TCL hook. laypnr keeps the setting in the layout
# database, so every later step times the ports against the tree's arrival
# at the registers.
align_virtual_clocks -follow
