[options]
mode bmc
depth 10
timeout 1800

[engines]
abc bmc3

[script]
read_slang -f rtl/mz_formal.f mz_rtx_desc_fv.sv --top mz_rtx_desc_fv
prep -top mz_rtx_desc_fv
memory_map
opt -fast

[files]
rtl ../rtl
mz_rtx_desc_fv.sv
