+incdir+dv/tb
dv/tb/rn_fp_ref.c
dv/tb/rn_tb_pkg.sv
dv/tb/rn_cluster_if.sv
dv/tb/rn_tb.sv
