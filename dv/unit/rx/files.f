rtl/pkg/mz_pkg.sv
rtl/if/mz_axis_if.sv
rtl/if/mz_cfg_if.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_install_if.sv
rtl/if/mz_txcommit_if.sv
rtl/if/mz_ackupd_if.sv
rtl/if/mz_rxevt_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
rtl/chk/mz_hs_chk.sv
rtl/chk/mz_fifo_chk.sv
dv/macros/fakeregfile_128x64.sv
rtl/rx/mz_rx_pkg.sv
rtl/rx/mz_rx_parse.sv
rtl/rx/mz_rx_opt.sv
rtl/rx/mz_rx_csum.sv
rtl/rx/mz_rx_cam.sv
rtl/rx/mz_rx_fifo.sv
rtl/rx/mz_rx_ack.sv
rtl/rx/mz_rx_deliver.sv
rtl/rx/mz_rx.sv
rtl/rx/mz_rx_chk.sv
dv/unit/rx/tb_rx.sv
