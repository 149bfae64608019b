+define+RN_CFG_MIN
-f dv/unit/mdu/files.f
