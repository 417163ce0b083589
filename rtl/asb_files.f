// Sources of asb_top, paths relative to this list
asb_pkg.sv
asb_bch_pkg.sv
asb_chase_pkg.sv
asb_flip_pkg.sv
asb_syn_pkg.sv
asb_tx_pkg.sv
lib/asb_ram_sp.sv
lib/asb_ram_1r1w.sv
lib/asb_sync.sv
lib/asb_clk_gate.sv
lib/asb_csr_apb.sv
lib/asb_csr_crossing.sv
asb_bch_lane.sv
asb_bch_pool.sv
asb_blk_mem.sv
asb_blk_mem_tog.sv
asb_chase.sv
asb_chase_hard.sv
asb_chase_lane.sv
asb_chase_lrp.sv
asb_csr.sv
asb_csr_cnt.sv
asb_csr_hist.sv
asb_demap.sv
asb_egress.sv
asb_egress_align.sv
asb_egress_fifo.sv
asb_egress_popcnt.sv
asb_egress_row.sv
asb_flip.sv
asb_flip_adm.sv
asb_flip_adm_a.sv
asb_flip_adm_d.sv
asb_flip_form.sv
asb_flip_merge.sv
asb_flip_sel.sv
asb_flip_syn_bank.sv
asb_flip_tog_bank.sv
asb_frm_rx.sv
asb_frm_rx_cmp.sv
asb_frm_rx_lock.sv
asb_frm_rx_rot.sv
asb_sched.sv
asb_sched_prog.sv
asb_syn.sv
asb_syn_bank.sv
asb_syn_calc.sv
asb_syn_emit.sv
asb_syn_store.sv
asb_tx.sv
asb_tx_buf.sv
asb_tx_chan.sv
asb_tx_enc.sv
asb_tx_frm.sv
asb_tx_grp.sv
asb_tx_fill.sv
asb_tx_ham.sv
asb_tx_ingress.sv
asb_tx_out.sv
asb_tx_rem.sv
asb_top.sv
