[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL asb_pkg.sv asb_sched.sv asb_sched_prog.sv asb_sched_fv.sv --top asb_sched_fv
prep -top asb_sched_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
../rtl/asb_pkg.sv
../rtl/asb_sched.sv
../rtl/asb_sched_prog.sv
asb_sched_fv.sv
