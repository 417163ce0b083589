`verilator_config
// keep per-module code shared across instances, for compile time
no_inline -module "asb_tx_rem"
no_inline -module "asb_tx_grp"
no_inline -module "asb_tx_frm"
no_inline -module "asb_tx_buf"
