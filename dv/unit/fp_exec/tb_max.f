+define+RN_CFG_MAX
-f dv/unit/fp_exec/files.f
