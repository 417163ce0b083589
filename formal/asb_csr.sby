[tasks]
steady
core_reset
apb_reset

[options]
mode bmc
depth 48
multiclock on

[engines]
abc bmc3

[script]
steady: read_slang -D SYNTHESIS -D FORMAL -D STEADY asb_pkg.sv asb_sync_fv.sv asb_csr.sv asb_csr_apb.sv asb_csr_crossing.sv asb_csr_cnt.sv asb_csr_hist.sv asb_csr_fv.sv --top asb_csr_fv
core_reset: read_slang -D SYNTHESIS -D FORMAL -D CORE_RESET asb_pkg.sv asb_sync_fv.sv asb_csr.sv asb_csr_apb.sv asb_csr_crossing.sv asb_csr_cnt.sv asb_csr_hist.sv asb_csr_fv.sv --top asb_csr_fv
apb_reset: read_slang -D SYNTHESIS -D FORMAL -D APB_RESET asb_pkg.sv asb_sync_fv.sv asb_csr.sv asb_csr_apb.sv asb_csr_crossing.sv asb_csr_cnt.sv asb_csr_hist.sv asb_csr_fv.sv --top asb_csr_fv
prep -top asb_csr_fv
flatten
setundef -undriven -anyseq
opt -full
splitcells
opt_merge -share_all
opt -full
opt_clean

[files]
../rtl/asb_pkg.sv
asb_sync_fv.sv
../rtl/asb_csr.sv
../rtl/lib/asb_csr_apb.sv
../rtl/lib/asb_csr_crossing.sv
../rtl/asb_csr_cnt.sv
../rtl/asb_csr_hist.sv
asb_csr_fv.sv
