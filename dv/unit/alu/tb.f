+define+RN_CFG_DEFAULT
-f dv/unit/alu/files.f
