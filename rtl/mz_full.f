rtl/pkg/mz_pkg.sv
rtl/trig/mz_trig_pkg.sv
rtl/tmpl/mz_tmpl_pkg.sv
rtl/sess/mz_sess_pkg.sv
rtl/aes/mz_aes_pkg.sv
rtl/ghash/mz_ghash_pkg.sv
rtl/rx/mz_rx_pkg.sv
rtl/tmr/mz_tmr_pkg.sv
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
rtl/if/mz_frame_done_if.sv
rtl/if/mz_gen_if.sv
rtl/if/mz_gh_fix_if.sv
rtl/if/mz_gh_rdy_if.sv
rtl/if/mz_gh_tmpl_if.sv
rtl/if/mz_hbuf_rd_if.sv
rtl/if/mz_hit_if.sv
rtl/if/mz_hs_tag_if.sv
rtl/if/mz_install_if.sv
rtl/if/mz_job_if.sv
rtl/if/mz_ks_job_if.sv
rtl/if/mz_ks_rd_if.sv
rtl/if/mz_rec_if.sv
rtl/if/mz_resend_if.sv
rtl/if/mz_ring_stat_if.sv
rtl/if/mz_ring_wr_if.sv
rtl/if/mz_rtx_req_if.sv
rtl/if/mz_rxevt_if.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_tag_if.sv
rtl/if/mz_tmr_req_if.sv
rtl/if/mz_prep_if.sv
rtl/if/mz_tpl_rd_if.sv
rtl/if/mz_txcommit_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_fifo_ram.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
rtl/common/mz_ram_sp.sv
rtl/common/mz_ram_sp_macro.sv
rtl/common/mz_skid.sv
rtl/host/mz_host.sv
rtl/host/mz_host_axi.sv
rtl/host/mz_host_cmdq.sv
rtl/host/mz_host_evt.sv
rtl/host/mz_host_hbuf.sv
rtl/host/mz_host_regs.sv
rtl/trig/mz_trig.sv
rtl/trig/mz_trig_cmp.sv
rtl/trig/mz_trig_order.sv
rtl/trig/mz_trig_place.sv
rtl/trig/mz_trig_rate.sv
rtl/trig/mz_trig_table.sv
rtl/trig/mz_trig_drain.sv
rtl/trig/mz_trig_map.sv
rtl/trig/mz_trig_target.sv
rtl/trig/mz_trig_upd.sv
rtl/trig/mz_trig_use.sv
rtl/trig/mz_trig_count.sv
rtl/tmpl/mz_tmpl.sv
rtl/tmpl/mz_tmpl_ctr.sv
rtl/tmpl/mz_tmpl_fix.sv
rtl/tmpl/mz_tmpl_load.sv
rtl/tmpl/mz_tmpl_patch.sv
rtl/tmpl/mz_tmpl_prep.sv
rtl/tmpl/mz_tmpl_store.sv
rtl/tmpl/mz_tmpl_stream.sv
rtl/tmpl/mz_tmpl_tod.sv
rtl/sess/mz_sess.sv
rtl/sess/mz_sess_admit.sv
rtl/sess/mz_sess_build.sv
rtl/sess/mz_sess_commit.sv
rtl/sess/mz_sess_ctl.sv
rtl/sess/mz_sess_evt.sv
rtl/sess/mz_sess_give.sv
rtl/sess/mz_sess_prep.sv
rtl/sess/mz_sess_fire.sv
rtl/sess/mz_sess_hsend.sv
rtl/sess/mz_sess_sched.sv
rtl/sess/mz_sess_table.sv
rtl/sess/mz_sess_tsclk.sv
rtl/txb/mz_txb.sv
rtl/txb/mz_txb_beat.sv
rtl/txb/mz_txb_ctl.sv
rtl/txb/mz_txb_hdr.sv
rtl/txb/mz_txb_stage.sv
rtl/txb/mz_txb_seal.sv
rtl/txb/mz_txb_copy.sv
rtl/txb/mz_txb_done.sv
rtl/txb/mz_txb_tls.sv
rtl/aes/mz_aes.sv
rtl/aes/mz_aes_keyexp.sv
rtl/aes/mz_aes_ksbuf.sv
rtl/aes/mz_aes_pipe.sv
rtl/aes/mz_aes_round.sv
rtl/aes/mz_aes_sbox.sv
rtl/aes/mz_aes_sched.sv
rtl/ghash/mz_ghash.sv
rtl/ghash/mz_ghash_arb.sv
rtl/ghash/mz_ghash_fix.sv
rtl/ghash/mz_ghash_hs.sv
rtl/ghash/mz_ghash_mul.sv
rtl/ghash/mz_ghash_pow.sv
rtl/ghash/mz_ghash_chain.sv
rtl/ghash/mz_ghash_scan.sv
rtl/ghash/mz_ghash_part.sv
rtl/ghash/mz_ghash_pass.sv
rtl/ghash/mz_ghash_blist.sv
rtl/ghash/mz_ghash_slots.sv
rtl/ghash/mz_ghash_start.sv
rtl/ghash/mz_ghash_pre.sv
rtl/rtx/mz_rtx.sv
rtl/rtx/mz_rtx_desc.sv
rtl/rtx/mz_rtx_rd.sv
rtl/rtx/mz_rtx_wfifo.sv
rtl/rtx/mz_rtx_wpack.sv
rtl/rtx/mz_rtx_wr.sv
rtl/rx/mz_rx.sv
rtl/rx/mz_rx_ack.sv
rtl/rx/mz_rx_cam.sv
rtl/rx/mz_rx_csum.sv
rtl/rx/mz_rx_deliver.sv
rtl/rx/mz_rx_fifo.sv
rtl/rx/mz_rx_opt.sv
rtl/rx/mz_rx_parse.sv
rtl/tmr/mz_tmr.sv
rtl/tmr/mz_tmr_add.sv
rtl/tmr/mz_tmr_cc.sv
rtl/tmr/mz_tmr_rtt.sv
rtl/tmr/mz_tmr_state.sv
rtl/tmr/mz_tmr_sweep.sv
rtl/tmr/mz_tmr_pend.sv
rtl/top/mz_top.sv
