[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL asb_pkg.sv asb_ram_1r1w.sv asb_egress_fifo.sv asb_egress_fifo_fv.sv --top asb_egress_fifo_fv
prep -top asb_egress_fifo_fv
flatten
memory_map
opt -full
splitcells
opt_merge -share_all
opt -full
opt_merge -share_all
opt_clean

[files]
../rtl/asb_pkg.sv
../rtl/lib/asb_ram_1r1w.sv
../rtl/asb_egress_fifo.sv
asb_egress_fifo_fv.sv
