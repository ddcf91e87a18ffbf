+define+MZ_CFG_FORMAL
-f rtl/mz_full.f
