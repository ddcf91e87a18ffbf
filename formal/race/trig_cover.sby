[options]
mode cover
depth 40
timeout 10800

[engines]
smtbmc yices

[script]
read_slang -f rtl/mz_formal.f -DMZ_FV_RACE -DMZ_FV_COVER mz_trig_fv.sv --top mz_trig_fv
prep -top mz_trig_fv
memory_map
opt -fast

[files]
rtl ../../rtl
mz_trig_fv.sv ../mz_trig_fv.sv
