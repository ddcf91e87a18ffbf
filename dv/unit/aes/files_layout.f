+define+MZ_CFG_LAYOUT
-f dv/unit/aes/files.f
