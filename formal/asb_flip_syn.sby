[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL asb_pkg.sv asb_flip_pkg.sv asb_flip_syn_bank.sv asb_flip_syn_fv.sv --top asb_flip_syn_fv
prep -top asb_flip_syn_fv
flatten
memory_map
opt -full
opt_clean

[files]
../rtl/asb_pkg.sv
../rtl/asb_flip_pkg.sv
../build/formal/src/asb_flip_syn_bank.sv
asb_flip_syn_fv.sv
