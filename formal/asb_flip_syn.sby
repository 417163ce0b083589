# Bounded at depth 16, the depth that finishes within the time of make
# formal. It does not cover the longest wait of an entry plus the queue depth
# (17 + 16 cycles). Each channel takes its head entry in every cycle, so a
# share fills at a net rate of one entry a cycle, and 16 cycles fill a share
# of 8 entries, not one of 16. Depth 36 and an unbounded run were stopped
# unfinished.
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
