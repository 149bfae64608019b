+define+RN_CFG_MIN
-f dv/unit/alu/files.f
