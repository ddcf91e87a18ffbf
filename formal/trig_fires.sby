[options]
mode bmc
depth 28
timeout 3600

[engines]
abc bmc3

[script]
read_slang -f rtl/mz_formal.f mz_trig_fv.sv --top mz_trig_fv
prep -top mz_trig_fv
memory_map
opt -fast

[files]
rtl ../rtl
mz_trig_fv.sv
