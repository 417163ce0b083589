# fault copy: asb_bch_pool.sv
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL asb_pkg.sv asb_bch_pkg.sv asb_bch_lane.sv asb_bch_pool.sv asb_bch_pool_fault.sv asb_bch_pool_miter.sv --top asb_bch_pool_miter
prep -top asb_bch_pool_miter
flatten
memory_map
opt -full
opt_merge -share_all
opt -full
opt_clean

[files]
@ROOT@/rtl/asb_pkg.sv
@ROOT@/rtl/asb_bch_pkg.sv
@ROOT@/rtl/asb_bch_lane.sv
@ROOT@/rtl/asb_bch_pool.sv
@FAULT@/asb_bch_pool_fault.sv
@ROOT@/dv/mutants/equiv/asb_bch_pool_miter.sv
