# =============================================================================
# asb_synth.sdc : fanout limit of full-size synthesis
# =============================================================================

# Read after the unit or top constraints. Synthesis builds the buffer trees
# of wide nets into the netlist under this limit instead of leaving them to
# layout, so that the netlist read back is timed with the loads it drives.
set_max_fanout 32 [current_design]
