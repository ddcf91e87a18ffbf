[tasks]
lost
won
modify
exhausted

[options]
mode bmc
depth 40
timeout 10800

[engines]
abc bmc3

[script]
lost: read_slang -f rtl/mz_formal.f -DMZ_FV_RACE -DMZ_FV_RACE_SCRIPT -DMZ_FV_REACH_LOST mz_trig_fv.sv --top mz_trig_fv
won: read_slang -f rtl/mz_formal.f -DMZ_FV_RACE -DMZ_FV_RACE_SCRIPT -DMZ_FV_REACH_WON mz_trig_fv.sv --top mz_trig_fv
modify: read_slang -f rtl/mz_formal.f -DMZ_FV_RACE -DMZ_FV_RACE_SCRIPT -DMZ_FV_REACH_MODIFY mz_trig_fv.sv --top mz_trig_fv
exhausted: read_slang -f rtl/mz_formal.f -DMZ_FV_RACE -DMZ_FV_RACE_SCRIPT -DMZ_FV_REACH_DISARM mz_trig_fv.sv --top mz_trig_fv
prep -top mz_trig_fv
memory_map
opt -fast

[files]
rtl ../../rtl
mz_trig_fv.sv ../mz_trig_fv.sv
