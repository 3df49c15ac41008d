# ----------------------------------------------------------------------------
# pnr_ports.tcl : router hook, port clocks follow the tree
# ----------------------------------------------------------------------------
# Sourced before clock tree synthesis. laypnr keeps the setting in the
# database, so every later step and the final report time the ports of the
# virtual clocks against the arrival of the unit's own tree.

align_virtual_clocks -follow
