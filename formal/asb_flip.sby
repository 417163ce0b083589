# The intake forms its key bitmaps from 144 flips in each of 48 banks, which
# unrolls past the frontend's default limit of 4,000.
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --unroll-limit=16000 --blackboxed-module asb_flip_merge --blackboxed-module asb_flip_syn_bank --blackboxed-module asb_flip_tog_bank --blackboxed-module asb_flip_adm asb_pkg.sv asb_flip_pkg.sv asb_flip.sv asb_flip_merge.sv asb_flip_sel.sv asb_flip_form.sv asb_ram_1r1w.sv fakeregfile_64x64.sv asb_flip_syn_bank.sv asb_flip_tog_bank.sv asb_flip_adm_a.sv asb_flip_adm_d.sv asb_flip_adm.sv asb_flip_fv.sv --top asb_flip_fv
cutpoint -blackbox
prep -top asb_flip_fv
flatten
opt -full
opt_clean

[files]
../rtl/asb_pkg.sv
../rtl/asb_flip_pkg.sv
../rtl/asb_flip.sv
../rtl/asb_flip_merge.sv
../rtl/asb_flip_sel.sv
../rtl/asb_flip_form.sv
../rtl/lib/asb_ram_1r1w.sv
../rtl/sim/fakeregfile_64x64.sv
../build/formal/src/asb_flip_syn_bank.sv
../build/formal/src/asb_flip_tog_bank.sv
../rtl/asb_flip_adm_a.sv
../rtl/asb_flip_adm_d.sv
../rtl/asb_flip_adm.sv
asb_flip_fv.sv
