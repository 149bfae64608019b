+define+RN_CFG_DEFAULT
+define+RN_FPU_TB_SCALE=4
-f dv/unit/fpu/files.f
