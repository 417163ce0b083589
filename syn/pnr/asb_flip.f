// =============================================================================
// asb_flip.f : sources of asb_flip for layout, one channel and four banks
// =============================================================================

-GNUM_CH=1
-GBUILT_BANKS=4

rtl/asb_pkg.sv
rtl/asb_flip_pkg.sv
rtl/asb_flip_form.sv
rtl/asb_flip_sel.sv
rtl/lib/asb_ram_1r1w.sv
rtl/asb_flip_merge.sv
rtl/asb_flip_adm_a.sv
rtl/asb_flip_adm_d.sv
rtl/asb_flip_adm.sv
rtl/asb_flip_syn_bank.sv
rtl/asb_flip_tog_bank.sv
rtl/asb_flip.sv
