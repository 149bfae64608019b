+define+RN_CFG_DEFAULT
+define+RN_FPU_TB_SCALE=8
+define+RN_FPU_MIN_OPS=100000
-f dv/unit/fpu/files.f
