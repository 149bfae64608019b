+define+RN_CFG_DEFAULT
-f dv/unit/fp_exec/files.f
