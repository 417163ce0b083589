// =============================================================================
// asb_csr.f : sources of asb_csr for layout
// =============================================================================

rtl/asb_pkg.sv
rtl/lib/asb_sync.sv
rtl/lib/asb_csr_apb.sv
rtl/lib/asb_csr_crossing.sv
rtl/asb_csr_cnt.sv
rtl/asb_csr_hist.sv
rtl/asb_csr.sv
