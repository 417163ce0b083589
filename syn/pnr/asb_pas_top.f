// =============================================================================
// asb_pas_top.f : sources of asb_pas_top for layout, N = 16
// =============================================================================

-GN=16
-GGROUP_BITS=80

rtl/pas/asb_pas_binom_pkg.sv
rtl/pas/asb_pas_pkg.sv
rtl/lib/asb_csr_apb.sv
rtl/lib/asb_csr_crossing.sv
rtl/lib/asb_ram_1r1w.sv
rtl/lib/asb_sync.sv
rtl/pas/asb_pas_match.sv
rtl/pas/asb_pas_dematch.sv
rtl/pas/asb_pas_tx_in.sv
rtl/pas/asb_pas_tx_out.sv
rtl/pas/asb_pas_rx_in.sv
rtl/pas/asb_pas_rx_out.sv
rtl/pas/asb_pas_csr.sv
rtl/pas/asb_pas_top.sv
