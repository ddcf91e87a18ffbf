[options]
mode cover
depth 14
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -f rtl/mz_formal.f -DMZ_FV_QUEUE -DMZ_FV_COVER dv/macros/fakeregfile_128x64.sv mz_txb_fv.sv --top mz_txb_fv
prep -top mz_txb_fv
cutpoint t:$mem_v2 n:*.u_rf.mem %i
opt_clean

[files]
rtl ../../rtl
dv/macros ../../dv/macros
mz_txb_fv.sv ../mz_txb_fv.sv
