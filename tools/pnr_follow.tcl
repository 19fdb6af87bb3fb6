# ============================================================================
# pnr_follow.tcl : align the port clocks with the clock tree
# ============================================================================

# The setting is kept in the database, so every later step of the flow times
# the ports against the tree as it stands then.
align_virtual_clocks -follow
