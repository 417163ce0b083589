[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL asb_pas_binom_pkg.sv asb_pas_pkg.sv asb_ram_1r1w.sv asb_pas_dematch.sv asb_pas_rx_in.sv asb_pas_rx_out.sv asb_pas_rx_fv.sv --top asb_pas_rx_fv
prep -top asb_pas_rx_fv
flatten
memory_map
opt -full
opt_clean

[files]
../rtl/pas/asb_pas_binom_pkg.sv
../rtl/pas/asb_pas_pkg.sv
../rtl/lib/asb_ram_1r1w.sv
../build/formal/src/pas/asb_pas_dematch.sv
../build/formal/src/pas/asb_pas_rx_in.sv
../build/formal/src/pas/asb_pas_rx_out.sv
asb_pas_rx_fv.sv
