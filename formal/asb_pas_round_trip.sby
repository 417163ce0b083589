[options]
mode prove
depth 36

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL asb_pas_binom_pkg.sv asb_pas_pkg.sv asb_pas_match.sv asb_pas_dematch.sv asb_pas_round_trip_fv.sv --top asb_pas_round_trip_fv
prep -top asb_pas_round_trip_fv
flatten
opt -full
opt_clean

[files]
../rtl/pas/asb_pas_binom_pkg.sv
../rtl/pas/asb_pas_pkg.sv
../build/formal/src/pas/asb_pas_match.sv
../build/formal/src/pas/asb_pas_dematch.sv
asb_pas_round_trip_fv.sv
