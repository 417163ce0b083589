// =============================================================================
// asb_demap.f : sources of asb_demap for layout
// =============================================================================

rtl/asb_pkg.sv
rtl/asb_demap.sv
