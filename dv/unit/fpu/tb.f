+define+RN_CFG_DEFAULT
-f dv/unit/fpu/files.f
