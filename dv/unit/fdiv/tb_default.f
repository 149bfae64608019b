+define+RN_CFG_DEFAULT
+define+RN_FDIV_OPS=110000
+define+RN_FDIV_MIN_COMPARED=100000
-f dv/unit/fdiv/files.f
