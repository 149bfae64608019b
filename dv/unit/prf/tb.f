+define+RN_CFG_DEFAULT
-f dv/unit/prf/files.f
