+define+RN_CFG_MAX
-f rtl/rn_cluster.f
