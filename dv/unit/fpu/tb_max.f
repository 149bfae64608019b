+define+RN_CFG_MAX
-f dv/unit/fpu/files.f
