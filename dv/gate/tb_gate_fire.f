+define+MZ_CFG_LAYOUT
rtl/pkg/mz_pkg.sv
-f dv/tb/tb_bench.f
