`verilator_config
// Only the testbench ports and the aligner outputs are made visible, because
// marking every signal public slows the model several times over.
public_flat_rw -module "tb_frm_rx" -var "i_*"
public_flat_rd -module "tb_frm_rx" -var "o_status"
public_flat_rd -module "tb_frm_rx" -var "out_llr_r"
