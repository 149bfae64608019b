+incdir+dv/unit/fp_exec
rtl/rn_pkg.sv
rtl/rn_fp_pkg.sv
rtl/rn_adder.sv
rtl/rn_csa_tree.sv
rtl/rn_fp_short.sv
rtl/rn_fp_cvt.sv
rtl/rn_fma_pkg.sv
rtl/rn_fma_unpack.sv
rtl/rn_fma_tree.sv
rtl/rn_fma_sum.sv
rtl/rn_fma_norm.sv
rtl/rn_fma_round.sv
rtl/rn_fma.sv
rtl/chk/rn_fp_short_chk.sv
rtl/chk/rn_fp_cvt_chk.sv
rtl/chk/rn_fma_chk.sv
dv/tb/rn_fp_ref.c
dv/tb/rn_fp_ref_selftest.c
dv/unit/fp_exec/rn_fp_exec_tb.sv
