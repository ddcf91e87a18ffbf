+define+MZ_CFG_FORMAL
-f dv/unit/trig/files.f
