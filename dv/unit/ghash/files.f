rtl/pkg/mz_pkg.sv
rtl/aes/mz_aes_pkg.sv
rtl/ghash/mz_ghash_pkg.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_cfg_if.sv
rtl/if/mz_install_if.sv
rtl/if/mz_aes_key_if.sv
rtl/if/mz_ks_rd_if.sv
rtl/if/mz_gh_tmpl_if.sv
rtl/if/mz_gh_fix_if.sv
rtl/if/mz_gh_rdy_if.sv
rtl/if/mz_tag_if.sv
rtl/if/mz_hs_tag_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
dv/macros/fakeregfile_128x64.sv
rtl/ghash/mz_ghash_mul.sv
rtl/ghash/mz_ghash_arb.sv
rtl/ghash/mz_ghash_pow.sv
rtl/ghash/mz_ghash_chain.sv
rtl/ghash/mz_ghash_scan.sv
rtl/ghash/mz_ghash_part.sv
rtl/ghash/mz_ghash_pass.sv
rtl/ghash/mz_ghash_blist.sv
rtl/ghash/mz_ghash_slots.sv
rtl/ghash/mz_ghash_start.sv
rtl/ghash/mz_ghash_pre.sv
rtl/ghash/mz_ghash_fix.sv
rtl/ghash/mz_ghash_hs.sv
rtl/ghash/mz_ghash.sv
rtl/chk/mz_hs_chk.sv
rtl/ghash/mz_ghash_chk.sv
dv/unit/ghash/tb_ghash.sv
