[options]
mode bmc
depth 10
timeout 1800

[engines]
abc bmc3

[script]
read_slang -f rtl/mz_formal.f -DMZ_FV_RING mz_sess_fv.sv --top mz_sess_fv
prep -top mz_sess_fv
memory_map
opt -fast

[files]
rtl ../rtl
mz_sess_fv.sv
