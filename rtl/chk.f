rtl/chk/mz_fifo_chk.sv
rtl/chk/mz_hs_chk.sv
rtl/chk/mz_skid_chk.sv
rtl/host/mz_host_chk.sv
rtl/trig/mz_trig_chk.sv
rtl/tmpl/mz_tmpl_chk.sv
rtl/sess/mz_sess_chk.sv
rtl/sess/mz_sess_prep_chk.sv
rtl/sess/mz_sess_fire_chk.sv
rtl/txb/mz_txb_chk.sv
rtl/txb/mz_txb_prep_chk.sv
rtl/aes/mz_aes_chk.sv
rtl/ghash/mz_ghash_chk.sv
rtl/rtx/mz_rtx_chk.sv
rtl/rx/mz_rx_chk.sv
rtl/tmr/mz_tmr_chk.sv
