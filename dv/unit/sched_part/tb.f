+define+RN_CFG_DEFAULT
-f dv/unit/sched_part/files.f
