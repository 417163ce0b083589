[tasks]
steady
apb_reset
apb_reset_order
core_reset

[options]
steady: mode bmc
steady: depth 128
apb_reset: mode prove
apb_reset_order: mode bmc
apb_reset_order: depth 128
core_reset: mode bmc
core_reset: depth 128
multiclock on

[engines]
steady: abc bmc3
apb_reset: abc pdr
apb_reset_order: abc bmc3
core_reset: abc bmc3

[script]
steady: read_slang -D SYNTHESIS -D FORMAL -D STEADY asb_pkg.sv asb_sync.sv asb_csr.sv asb_csr_apb.sv asb_csr_cnt.sv asb_csr_hist.sv asb_csr_fv.sv --top asb_csr_fv
apb_reset: read_slang -D SYNTHESIS -D FORMAL -D HUNG_ONLY asb_pkg.sv asb_sync.sv asb_csr.sv asb_csr_apb.sv asb_csr_cnt.sv asb_csr_hist.sv asb_csr_fv.sv --top asb_csr_fv
apb_reset_order: read_slang -D SYNTHESIS -D FORMAL -D NO_HUNG asb_pkg.sv asb_sync.sv asb_csr.sv asb_csr_apb.sv asb_csr_cnt.sv asb_csr_hist.sv asb_csr_fv.sv --top asb_csr_fv
core_reset: read_slang -D SYNTHESIS -D FORMAL -D CORE_RESET -D NO_HUNG asb_pkg.sv asb_sync.sv asb_csr.sv asb_csr_apb.sv asb_csr_cnt.sv asb_csr_hist.sv asb_csr_fv.sv --top asb_csr_fv
prep -top asb_csr_fv
flatten
opt -full
splitcells
opt_merge -share_all
opt -full
opt_clean

[files]
../rtl/asb_pkg.sv
../rtl/lib/asb_sync.sv
../rtl/asb_csr.sv
../rtl/asb_csr_apb.sv
../rtl/asb_csr_cnt.sv
../rtl/asb_csr_hist.sv
asb_csr_fv.sv
