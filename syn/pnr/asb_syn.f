// =============================================================================
// asb_syn.f : sources of asb_syn for layout, one channel and four store banks
// =============================================================================

-GNUM_CH=1
-GBUILT_BANKS=4

rtl/asb_pkg.sv
rtl/asb_syn_pkg.sv
rtl/asb_syn_calc.sv
rtl/asb_syn_emit.sv
rtl/asb_syn_bank.sv
rtl/asb_syn_store.sv
rtl/asb_syn.sv
