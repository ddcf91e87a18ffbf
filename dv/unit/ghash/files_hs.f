rtl/pkg/mz_pkg.sv
rtl/aes/mz_aes_pkg.sv
rtl/ghash/mz_ghash_pkg.sv
rtl/if/mz_hs_tag_if.sv
rtl/common/mz_ram_1r1w.sv
rtl/common/mz_ram_1r1w_macro.sv
dv/macros/fakeregfile_128x64.sv
rtl/ghash/mz_ghash_mul.sv
rtl/ghash/mz_ghash_arb.sv
rtl/ghash/mz_ghash_hs.sv
dv/unit/ghash/tb_ghash_hs.sv
