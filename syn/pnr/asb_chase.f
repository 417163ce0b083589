// =============================================================================
// asb_chase.f : sources of asb_chase for layout, two lanes
// =============================================================================

-GLANES=2

rtl/asb_pkg.sv
rtl/asb_chase_pkg.sv
rtl/asb_chase_hard.sv
rtl/asb_chase_lrp.sv
rtl/asb_chase_lane.sv
rtl/asb_chase.sv
