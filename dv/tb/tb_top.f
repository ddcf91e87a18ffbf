-f rtl/mz_full.f
-f rtl/chk.f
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
dv/tb/tb_top.sv
