rtl/pkg/mz_pkg.sv
rtl/if/mz_axi_if.sv
rtl/if/mz_ring_wr_if.sv
rtl/if/mz_resend_if.sv
rtl/if/mz_rtx_req_if.sv
rtl/if/mz_ring_stat_if.sv
rtl/if/mz_install_if.sv
rtl/if/mz_txcommit_if.sv
rtl/if/mz_ackupd_if.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_cfg_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_fifo_ram.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
rtl/common/mz_ram_sp.sv
rtl/common/mz_ram_sp_macro.sv
rtl/chk/mz_fifo_chk.sv
dv/macros/fakeregfile_128x64.sv
rtl/rtx/mz_rtx_wfifo.sv
rtl/rtx/mz_rtx_wpack.sv
rtl/rtx/mz_rtx_wr.sv
rtl/rtx/mz_rtx_desc.sv
rtl/rtx/mz_rtx_rd.sv
rtl/rtx/mz_rtx.sv
rtl/rtx/mz_rtx_chk.sv
dv/unit/rtx/tb_rtx.sv
