+define+RN_CFG_DEFAULT
-f dv/unit/fdiv/files.f
