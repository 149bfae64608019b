+define+RN_CFG_MAX
-f dv/unit/dispatch/files.f
