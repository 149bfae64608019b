+define+RN_CFG_PNR
+incdir+dv/tb
dv/tb/rn_fp_ref.c
rtl/rn_pkg.sv
dv/tb/rn_tb_pkg.sv
dv/tb/rn_cluster_if.sv
dv/gls/rn_gls_tb.sv
