+incdir+dv/unit/fp_exec
rtl/rn_pkg.sv
rtl/rn_fp_pkg.sv
rtl/rn_fdiv.sv
dv/tb/rn_fp_ref.c
dv/unit/fdiv/rn_fdiv_tb.sv
