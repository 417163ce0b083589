# Bounded at depth 32, the depth that finishes within the time of make
# formal. Requests leave only when the free ready input allows, so 32 cycles
# hold the fill of a full share of 16 entries at two a cycle, the share held
# full and its drain, and every pointer wraps. With ready high an entry waits
# at most 17 cycles, so the longest wait plus the queue depth (33 cycles) is
# one cycle beyond the bound.
[options]
mode bmc
depth 32

[engines]
abc bmc3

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
