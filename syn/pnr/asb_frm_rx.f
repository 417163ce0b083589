// =============================================================================
// asb_frm_rx.f : sources of asb_frm_rx for layout
// =============================================================================

rtl/asb_pkg.sv
rtl/asb_frm_rx_cmp.sv
rtl/asb_frm_rx_lock.sv
rtl/asb_frm_rx_rot.sv
rtl/asb_frm_rx.sv
