[options]
mode prove
depth 4
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -f rtl/mz_formal.f mz_rtx_wr_fv.sv --top mz_rtx_wr_fv
prep -top mz_rtx_wr_fv
memory_map
opt -fast

[files]
rtl ../rtl
mz_rtx_wr_fv.sv
