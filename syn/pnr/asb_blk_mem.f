// =============================================================================
// asb_blk_mem.f : asb_blk_mem for layout, one channel, three banks each
// =============================================================================

-GNUM_CH=1
-GBUILT_DATA_BANKS=3
-GBUILT_TOG_BANKS=3

rtl/asb_pkg.sv
rtl/asb_syn_pkg.sv
rtl/lib/asb_ram_sp.sv
rtl/asb_blk_mem_tog.sv
rtl/asb_blk_mem.sv
