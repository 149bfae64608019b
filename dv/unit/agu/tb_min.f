+define+RN_CFG_MIN
-f dv/unit/agu/files.f
