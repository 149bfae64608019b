+define+RN_CFG_DEFAULT
+define+RN_FDIV_OPS=100000
-f dv/unit/fdiv/files.f
