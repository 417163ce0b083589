// Sources of asb_top, paths relative to this list
asb_pkg.sv
lib/asb_ram_sp.sv
lib/asb_ram_1r1w.sv
lib/asb_sync.sv
lib/asb_clk_gate.sv
asb_demap.sv
asb_frm_rx.sv
asb_chase.sv
asb_syn.sv
asb_blk_mem.sv
asb_bch_pool.sv
asb_sched.sv
asb_flip.sv
asb_egress.sv
asb_tx.sv
asb_csr.sv
asb_top.sv
