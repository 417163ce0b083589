// =============================================================================
// asb_egress.f : sources of asb_egress for layout
// =============================================================================

rtl/asb_pkg.sv
rtl/asb_egress_align.sv
rtl/lib/asb_ram_1r1w.sv
rtl/asb_egress_fifo.sv
rtl/asb_egress_popcnt.sv
rtl/asb_egress_row.sv
rtl/asb_egress.sv
