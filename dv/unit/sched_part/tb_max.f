+define+RN_CFG_MAX
-f dv/unit/sched_part/files.f
