# fault copy: asb_sched_prog.sv
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL asb_pkg.sv asb_sched_prog.sv asb_sched_prog_fault.sv asb_sched_prog_miter.sv --top asb_sched_prog_miter
prep -top asb_sched_prog_miter
flatten
opt -full
opt_merge -share_all
opt -full
opt_clean

[files]
@ROOT@/rtl/asb_pkg.sv
@ROOT@/rtl/asb_sched_prog.sv
@FAULT@/asb_sched_prog_fault.sv
@ROOT@/dv/mutants/equiv/asb_sched_prog_miter.sv
