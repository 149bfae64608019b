+define+RN_CFG_MAX
-f dv/unit/fdiv/files.f
