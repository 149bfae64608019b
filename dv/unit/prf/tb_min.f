+define+RN_CFG_MIN
-f dv/unit/prf/files.f
