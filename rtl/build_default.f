+define+RN_CFG_DEFAULT
-f rtl/rn_cluster.f
