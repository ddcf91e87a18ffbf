+define+MZ_CFG_LAYOUT
-f dv/unit/trig/files.f
