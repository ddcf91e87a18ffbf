+define+MZ_CFG_FORMAL
-f rtl/mz_full.f
-f rtl/chk.f
-f dv/tb/tb_bench.f
