rtl/pkg/mz_pkg.sv
rtl/trig/mz_trig_pkg.sv
rtl/if/mz_axis_if.sv
rtl/if/mz_cmd_if.sv
rtl/if/mz_done_if.sv
rtl/if/mz_hit_if.sv
rtl/if/mz_install_if.sv
rtl/if/mz_gen_if.sv
rtl/if/mz_bind_if.sv
rtl/if/mz_fire_rpt_if.sv
rtl/if/mz_stat_if.sv
rtl/if/mz_cfg_if.sv
rtl/common/mz_fifo.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
dv/macros/fakeregfile_128x64.sv
rtl/chk/mz_hs_chk.sv
rtl/chk/mz_fifo_chk.sv
rtl/trig/mz_trig_table.sv
rtl/trig/mz_trig_cmp.sv
rtl/trig/mz_trig_order.sv
rtl/trig/mz_trig_rate.sv
rtl/trig/mz_trig_use.sv
rtl/trig/mz_trig_count.sv
rtl/trig/mz_trig_place.sv
rtl/trig/mz_trig_drain.sv
rtl/trig/mz_trig_map.sv
rtl/trig/mz_trig_target.sv
rtl/trig/mz_trig_upd.sv
rtl/trig/mz_trig.sv
rtl/trig/mz_trig_chk.sv
dv/unit/trig/tb_trig.sv
