+incdir+dv/unit/fp_exec
rtl/rn_pkg.sv
rtl/rn_fp_pkg.sv
rtl/rn_adder.sv
rtl/rn_fdiv_core.sv
rtl/rn_fdiv.sv
rtl/chk/rn_fdiv_chk.sv
dv/tb/rn_fp_ref.c
dv/unit/fdiv/rn_fdiv_tb.sv
