rtl/pkg/mz_pkg.sv
rtl/sess/mz_sess_pkg.sv
rtl/if/mz_ackupd_if.sv
rtl/if/mz_aes_key_if.sv
rtl/if/mz_axi_if.sv
rtl/if/mz_axil_if.sv
rtl/if/mz_axis_if.sv
rtl/if/mz_bind_if.sv
rtl/if/mz_cfg_if.sv
rtl/if/mz_cmd_if.sv
rtl/if/mz_ctr_if.sv
rtl/if/mz_done_if.sv
rtl/if/mz_evt_if.sv
rtl/if/mz_fire_rpt_if.sv
rtl/if/mz_gh_rdy_if.sv
rtl/if/mz_frame_done_if.sv
rtl/if/mz_gen_if.sv
rtl/if/mz_hbuf_rd_if.sv
rtl/if/mz_hit_if.sv
rtl/if/mz_install_if.sv
rtl/if/mz_job_if.sv
rtl/if/mz_resend_if.sv
rtl/if/mz_ring_stat_if.sv
rtl/if/mz_rec_if.sv
rtl/if/mz_ring_wr_if.sv
rtl/if/mz_rtx_req_if.sv
rtl/if/mz_rxevt_if.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_tmr_req_if.sv
rtl/if/mz_prep_if.sv
rtl/if/mz_tpl_rd_if.sv
rtl/if/mz_txcommit_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
rtl/common/mz_ram_sp.sv
rtl/common/mz_ram_sp_macro.sv
rtl/common/mz_skid.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_2048x39.sv
rtl/sess/mz_sess_table.sv
rtl/sess/mz_sess_ctl.sv
rtl/sess/mz_sess_hsend.sv
rtl/sess/mz_sess_fire.sv
rtl/sess/mz_sess_tsclk.sv
rtl/sess/mz_sess_sched.sv
rtl/sess/mz_sess_admit.sv
rtl/sess/mz_sess_build.sv
rtl/sess/mz_sess_commit.sv
rtl/sess/mz_sess_evt.sv
rtl/sess/mz_sess_give.sv
rtl/sess/mz_sess_prep.sv
rtl/sess/mz_sess.sv
rtl/chk/mz_hs_chk.sv
rtl/chk/mz_fifo_chk.sv
rtl/sess/mz_sess_chk.sv
rtl/sess/mz_sess_prep_chk.sv
rtl/sess/mz_sess_fire_chk.sv
dv/unit/sess/tb_sess.sv
