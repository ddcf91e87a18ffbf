[options]
mode bmc
depth 36
timeout 10800

[engines]
abc bmc3

[script]
read_slang -f rtl/mz_formal.f -DMZ_FV_RACE mz_trig_fv.sv --top mz_trig_fv
prep -top mz_trig_fv
memory_map
opt -fast

[files]
rtl ../../rtl
mz_trig_fv.sv ../mz_trig_fv.sv
