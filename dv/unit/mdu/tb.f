+define+RN_CFG_DEFAULT
-f dv/unit/mdu/files.f
