+define+MZ_CFG_LAYOUT
-f rtl/mz_full.f
