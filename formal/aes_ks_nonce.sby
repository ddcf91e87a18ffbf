[options]
mode bmc
depth 12
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/mz_formal.f macros/fakeregfile_128x64.sv mz_aes_ksbuf_fv.sv --top mz_aes_ksbuf_fv
prep -top mz_aes_ksbuf_fv
memory_map
opt -fast

[files]
rtl ../rtl
macros ../dv/macros
mz_aes_ksbuf_fv.sv
