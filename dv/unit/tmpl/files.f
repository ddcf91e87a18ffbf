+incdir+dv/unit/tmpl
rtl/pkg/mz_pkg.sv
rtl/ghash/mz_ghash_pkg.sv
rtl/if/mz_bind_if.sv
rtl/if/mz_cfg_if.sv
rtl/if/mz_cmd_if.sv
rtl/if/mz_ctr_if.sv
rtl/if/mz_done_if.sv
rtl/if/mz_hbuf_rd_if.sv
rtl/if/mz_install_if.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_prep_if.sv
rtl/if/mz_tpl_rd_if.sv
rtl/if/mz_gh_tmpl_if.sv
rtl/if/mz_gh_fix_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_ram_sp.sv
rtl/common/mz_ram_sp_macro.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
rtl/chk/mz_hs_chk.sv
rtl/chk/mz_fifo_chk.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeregfile_128x64.sv
rtl/tmpl/mz_tmpl_pkg.sv
rtl/tmpl/mz_tmpl_tod.sv
rtl/tmpl/mz_tmpl_ctr.sv
rtl/tmpl/mz_tmpl_store.sv
rtl/tmpl/mz_tmpl_load.sv
rtl/tmpl/mz_tmpl_patch.sv
rtl/tmpl/mz_tmpl_prep.sv
rtl/tmpl/mz_tmpl_stream.sv
rtl/tmpl/mz_tmpl_fix.sv
rtl/tmpl/mz_tmpl.sv
rtl/tmpl/mz_tmpl_chk.sv
dv/unit/tmpl/tb_tmpl.sv
