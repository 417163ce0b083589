`verilator_config
// =============================================================================
// top_scope.vlt : scope and structure of the instrumented top-level build
// =============================================================================

// The tests drive the ports of the top, and the invariant checkers read
// signals throughout the design.
public_flat_rw -module "asb_top" -var "*"
public_flat_rd -module "*" -var "*"

// Modules are kept apart, so that every instance of a bank or lane shares
// the code of its module. Inlined into the top, the default build came to
// 4.6 million lines of C++.
no_inline -module "*"

// Macro models are not counted anywhere.
coverage_off -file "*/sim/fakeram7_64x256.sv"
coverage_off -file "*/sim/fakeram7_256x256.sv"
coverage_off -file "*/sim/fakeregfile_64x64.sv"

// Leaves instantiated per lane, bank or channel. Verilator counts every
// instance apart, so these files are measured by their own unit testbenches
// only, and the merged figure of each is its unit figure.
coverage_off -file "*/asb_bch_lane.sv"
coverage_off -file "*/asb_chase_lane.sv"
coverage_off -file "*/asb_frm_rx_cmp.sv"
coverage_off -file "*/asb_syn_bank.sv"
coverage_off -file "*/asb_blk_mem_tog.sv"
coverage_off -file "*/asb_flip_form.sv"
coverage_off -file "*/asb_flip_syn_bank.sv"
coverage_off -file "*/asb_flip_tog_bank.sv"
coverage_off -file "*/asb_tx_rem.sv"
