+define+RN_CFG_MIN
-f dv/unit/fdiv/files.f
