+define+RN_CFG_MIN
-f rtl/rn_cluster.f
