# Proved unbounded by k-induction. The harness asserts the invariants that
# make the step inductive: the reserved entries not yet written and the
# pointers of each share.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL asb_pkg.sv asb_flip_pkg.sv asb_flip_tog_bank.sv asb_flip_tog_fv.sv --top asb_flip_tog_fv
prep -top asb_flip_tog_fv
flatten
memory_map
opt -full
opt_clean

[files]
../rtl/asb_pkg.sv
../rtl/asb_flip_pkg.sv
../build/formal/src/asb_flip_tog_bank.sv
asb_flip_tog_fv.sv
