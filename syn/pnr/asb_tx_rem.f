// =============================================================================
// asb_tx_rem.f : sources of one transmit remainder slice for layout
// =============================================================================

-GCOLS=30
-GLANES=3

rtl/asb_pkg.sv
rtl/asb_tx_pkg.sv
rtl/asb_tx_rem.sv
