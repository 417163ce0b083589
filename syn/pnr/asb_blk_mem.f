// =============================================================================
// asb_blk_mem.f : sources of asb_blk_mem for layout
// =============================================================================

rtl/asb_pkg.sv
rtl/asb_syn_pkg.sv
rtl/lib/asb_ram_sp.sv
rtl/asb_blk_mem_tog.sv
rtl/asb_blk_mem.sv
