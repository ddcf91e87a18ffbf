rtl/pkg/mz_pkg.sv
rtl/if/mz_axi_if.sv
rtl/if/mz_axil_if.sv
rtl/if/mz_axis_if.sv
rtl/if/mz_cfg_if.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_cmd_if.sv
rtl/if/mz_done_if.sv
rtl/if/mz_evt_if.sv
rtl/if/mz_rxevt_if.sv
rtl/if/mz_hbuf_rd_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_skid.sv
rtl/common/mz_ram_sp.sv
rtl/common/mz_ram_sp_macro.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
rtl/chk/mz_hs_chk.sv
rtl/chk/mz_fifo_chk.sv
rtl/chk/mz_skid_chk.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeregfile_128x64.sv
rtl/host/mz_host_regs.sv
rtl/host/mz_host_axi.sv
rtl/host/mz_host_hbuf.sv
rtl/host/mz_host_cmdq.sv
rtl/host/mz_host_evt.sv
rtl/host/mz_host.sv
rtl/host/mz_host_chk.sv
dv/unit/host/tb_host.sv
