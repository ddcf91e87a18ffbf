+define+MZ_CFG_LAYOUT
rtl/pkg/mz_pkg.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeregfile_128x64.sv
dv/gate/tb_gate_reset.sv
