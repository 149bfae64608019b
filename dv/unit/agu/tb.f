+define+RN_CFG_DEFAULT
-f dv/unit/agu/files.f
