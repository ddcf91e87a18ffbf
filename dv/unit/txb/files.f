+incdir+dv/unit/txb
rtl/pkg/mz_pkg.sv
rtl/aes/mz_aes_pkg.sv
rtl/ghash/mz_ghash_pkg.sv
rtl/if/mz_axis_if.sv
rtl/if/mz_cfg_if.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_job_if.sv
rtl/if/mz_frame_done_if.sv
rtl/if/mz_prep_if.sv
rtl/if/mz_tpl_rd_if.sv
rtl/if/mz_hbuf_rd_if.sv
rtl/if/mz_ring_wr_if.sv
rtl/if/mz_resend_if.sv
rtl/if/mz_ks_rd_if.sv
rtl/if/mz_ks_job_if.sv
rtl/if/mz_rec_if.sv
rtl/if/mz_tag_if.sv
rtl/if/mz_hs_tag_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_skid.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
dv/macros/fakeregfile_128x64.sv
rtl/chk/mz_hs_chk.sv
rtl/chk/mz_fifo_chk.sv
rtl/chk/mz_skid_chk.sv
rtl/txb/mz_txb_hdr.sv
rtl/txb/mz_txb_beat.sv
rtl/txb/mz_txb_stage.sv
rtl/txb/mz_txb_seal.sv
rtl/txb/mz_txb_copy.sv
rtl/txb/mz_txb_done.sv
rtl/txb/mz_txb_ctl.sv
rtl/txb/mz_txb_tls.sv
rtl/txb/mz_txb.sv
rtl/txb/mz_txb_chk.sv
rtl/txb/mz_txb_prep_chk.sv
dv/unit/txb/tb_txb.sv
