[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang mz_sbox_figure.sv mz_sbox_figure_chk.sv --top mz_sbox_figure_chk
prep -top mz_sbox_figure_chk

[files]
mz_sbox_figure.sv
mz_sbox_figure_chk.sv
