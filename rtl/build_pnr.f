+define+RN_CFG_PNR
-f rtl/rn_cluster.f
