// Sources of asb_pas_top, paths relative to this list
asb_pas_binom_pkg.sv
asb_pas_pkg.sv
../lib/asb_csr_apb.sv
../lib/asb_csr_crossing.sv
../lib/asb_ram_1r1w.sv
../lib/asb_sync.sv
asb_pas_match.sv
asb_pas_dematch.sv
asb_pas_tx_in.sv
asb_pas_tx_out.sv
asb_pas_rx_in.sv
asb_pas_rx_out.sv
asb_pas_csr.sv
asb_pas_top.sv
