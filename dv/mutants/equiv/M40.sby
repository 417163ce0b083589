# fault copy: asb_bch_pkg.sv asb_bch_lane.sv
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL asb_pkg.sv asb_bch_pkg.sv asb_bch_lane.sv asb_bch_pkg_fault.sv asb_bch_lane_fault.sv asb_bch_lane_miter.sv --top asb_bch_lane_miter
prep -top asb_bch_lane_miter
flatten
memory_map
opt -full
opt_clean

[files]
@ROOT@/rtl/asb_pkg.sv
@ROOT@/rtl/asb_bch_pkg.sv
@ROOT@/rtl/asb_bch_lane.sv
@FAULT@/asb_bch_pkg_fault.sv
@FAULT@/asb_bch_lane_fault.sv
@ROOT@/dv/mutants/equiv/asb_bch_lane_miter.sv
