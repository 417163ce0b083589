// =============================================================================
// asb_bch_pool.f : sources of asb_bch_pool for layout, four lanes
// =============================================================================

-GLANES=4

rtl/asb_pkg.sv
rtl/asb_bch_pkg.sv
rtl/asb_bch_lane.sv
rtl/asb_bch_pool.sv
