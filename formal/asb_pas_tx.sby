[tasks]
credit
order

[options]
credit: mode prove
credit: depth 24
order: mode bmc
order: depth 22

[engines]
credit: smtbmc yices
order: abc bmc3

[script]
credit: read_slang -D SYNTHESIS -D FORMAL -D CREDIT asb_pas_binom_pkg.sv asb_pas_pkg.sv asb_ram_1r1w.sv asb_pas_match.sv asb_pas_tx_in.sv asb_pas_tx_out.sv asb_pas_tx_fv.sv --top asb_pas_tx_fv
order: read_slang -D SYNTHESIS -D FORMAL -D ORDER asb_pas_binom_pkg.sv asb_pas_pkg.sv asb_ram_1r1w.sv asb_pas_match.sv asb_pas_tx_in.sv asb_pas_tx_out.sv asb_pas_tx_fv.sv --top asb_pas_tx_fv
prep -top asb_pas_tx_fv
flatten
memory_map
opt -full
opt_clean

[files]
../rtl/pas/asb_pas_binom_pkg.sv
../rtl/pas/asb_pas_pkg.sv
../rtl/lib/asb_ram_1r1w.sv
../build/formal/src/pas/asb_pas_match.sv
../build/formal/src/pas/asb_pas_tx_in.sv
../build/formal/src/pas/asb_pas_tx_out.sv
asb_pas_tx_fv.sv
