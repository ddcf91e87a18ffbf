+define+MZ_CFG_LAYOUT
-f dv/unit/sess/files.f
