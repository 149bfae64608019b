+define+RN_CFG_MIN
-f dv/unit/dispatch/files.f
