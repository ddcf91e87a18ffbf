+define+MZ_CFG_FORMAL
-f dv/unit/tmr/files.f
