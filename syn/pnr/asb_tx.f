// =============================================================================
// asb_tx.f : sources of asb_tx for layout, one channel, two slices
// =============================================================================

-GNUM_CH=1
-GREM_SLICES=2

rtl/asb_pkg.sv
rtl/asb_tx_pkg.sv
rtl/asb_tx_buf.sv
rtl/asb_tx_rem.sv
rtl/asb_tx_enc.sv
rtl/asb_tx_frm.sv
rtl/asb_tx_fill.sv
rtl/asb_tx_grp.sv
rtl/asb_tx_chan.sv
rtl/asb_tx_ham.sv
rtl/asb_tx_ingress.sv
rtl/asb_tx_out.sv
rtl/asb_tx.sv
