rtl/pkg/mz_pkg.sv
rtl/aes/mz_aes_pkg.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_cfg_if.sv
rtl/if/mz_install_if.sv
rtl/if/mz_aes_key_if.sv
rtl/if/mz_rec_if.sv
rtl/if/mz_ks_rd_if.sv
rtl/if/mz_ks_job_if.sv
rtl/if/mz_gh_tmpl_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_fifo_ram.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
dv/macros/fakeregfile_128x64.sv
rtl/aes/mz_aes_sbox.sv
rtl/aes/mz_aes_round.sv
rtl/aes/mz_aes_pipe.sv
rtl/aes/mz_aes_keyexp.sv
rtl/aes/mz_aes_sched.sv
rtl/aes/mz_aes_ksbuf.sv
rtl/aes/mz_aes.sv
rtl/chk/mz_hs_chk.sv
rtl/aes/mz_aes_chk.sv
dv/unit/aes/tb_aes.sv
