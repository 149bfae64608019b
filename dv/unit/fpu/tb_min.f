+define+RN_CFG_MIN
-f dv/unit/fpu/files.f
