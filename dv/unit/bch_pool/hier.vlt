`verilator_config
// The lanes are verilated once and instantiated LANES times, which keeps the
// C++ build of the 48-lane pool short
hier_block -module "asb_bch_lane"
