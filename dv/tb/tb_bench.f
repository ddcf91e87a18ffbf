dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeregfile_128x64.sv
+incdir+dv/bfm
+incdir+dv/model
+incdir+dv/tb
dv/bfm/mz_tb_axis_tx_if.sv
dv/bfm/mz_tb_axis_rx_if.sv
dv/bfm/mz_tb_tick_if.sv
dv/bfm/mz_tb_evt_if.sv
dv/bfm/mz_tb_axil_if.sv
dv/bfm/mz_tb_axi_host_if.sv
dv/bfm/mz_tb_axi_ddr_if.sv
dv/bfm/mz_tb_ctl_if.sv
dv/tb/mz_tb_pkg.sv
dv/tb/mz_tb_cov.sv
dv/tb/tb_top.sv
