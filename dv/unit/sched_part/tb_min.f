+define+RN_CFG_MIN
-f dv/unit/sched_part/files.f
