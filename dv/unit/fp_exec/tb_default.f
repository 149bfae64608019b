+define+RN_CFG_DEFAULT
+define+RN_FP_EXEC_OPS=100000
-f dv/unit/fp_exec/files.f
