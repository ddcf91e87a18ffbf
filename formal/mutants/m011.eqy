# Receive parser against its copy with held_valid reset to 1.
# Write the copy first: python3 formal/mutants/mutate.py m011 build/mutsurv/m011

[gold]
read_slang ../../rtl/pkg/mz_pkg.sv ../../rtl/rx/mz_rx_pkg.sv ../../rtl/rx/mz_rx_parse.sv --top mz_rx_parse
prep -top mz_rx_parse
async2sync

[gate]
read_slang ../../rtl/pkg/mz_pkg.sv ../../rtl/rx/mz_rx_pkg.sv ../../build/mutsurv/m011/mz_rx_parse.sv --top mz_rx_parse
prep -top mz_rx_parse
async2sync

[nomatch]
gold-nomatch *held_valid
gate-nomatch *held_valid

[strategy sby]
use sby
depth 4
engine smtbmc yices
