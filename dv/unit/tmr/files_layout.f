+define+MZ_CFG_LAYOUT
-f dv/unit/tmr/files.f
