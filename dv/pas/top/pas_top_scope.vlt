`verilator_config
// =============================================================================
// pas_top_scope.vlt : ports of asb_pas_top reached by the testbench
// =============================================================================

// The runner builds with --public, under which Verilator itself gives the
// VPI no handle on the top. The tests need its ports only.
public_flat_rw -module "asb_pas_top" -var "*"
