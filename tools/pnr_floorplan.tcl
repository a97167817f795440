# =============================================================================
# pnr_floorplan.tcl : floorplan hook of the layout flow
# =============================================================================

# Port clock follows the tree
align_virtual_clocks -follow
