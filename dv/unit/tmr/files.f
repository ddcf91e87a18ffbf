+incdir+dv/unit/tmr
rtl/pkg/mz_pkg.sv
rtl/tmr/mz_tmr_pkg.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_cfg_if.sv
rtl/if/mz_install_if.sv
rtl/if/mz_txcommit_if.sv
rtl/if/mz_ackupd_if.sv
rtl/if/mz_tmr_req_if.sv
rtl/if/mz_rtx_req_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
dv/macros/fakeregfile_128x64.sv
rtl/chk/mz_fifo_chk.sv
rtl/chk/mz_hs_chk.sv
rtl/tmr/mz_tmr_add.sv
rtl/tmr/mz_tmr_rtt.sv
rtl/tmr/mz_tmr_cc.sv
rtl/tmr/mz_tmr_sweep.sv
rtl/tmr/mz_tmr_pend.sv
rtl/tmr/mz_tmr_state.sv
rtl/tmr/mz_tmr.sv
rtl/tmr/mz_tmr_chk.sv
dv/unit/tmr/tb_tmr.sv
