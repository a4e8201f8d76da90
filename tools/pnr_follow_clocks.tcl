# ============================================================================
# pnr_follow_clocks.tcl
# Virtual clocks of the port delays follow the tree
# ============================================================================

# Sourced by the flow after the floorplan. The setting is kept in the
# database, so every later step and report times the ports against a
# neighbour whose tree matches this block's own.
align_virtual_clocks -follow
