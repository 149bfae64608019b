+define+RN_CFG_MIN
-f dv/unit/fp_exec/files.f
