rtl/rn_pkg.sv
rtl/rn_fp_pkg.sv
rtl/rn_port_stage.sv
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
rtl/rn_fdiv_core.sv
rtl/rn_fdiv.sv
rtl/rn_fpu_pkg.sv
rtl/rn_fpu_issue.sv
rtl/rn_fpu_exec.sv
rtl/rn_fpu.sv
rtl/rn_wbsched.sv
rtl/chk/rn_fp_short_chk.sv
rtl/chk/rn_fp_cvt_chk.sv
rtl/chk/rn_fma_chk.sv
rtl/chk/rn_fpu_chk.sv
rtl/chk/rn_fpu_issue_chk.sv
rtl/chk/rn_fpu_exec_chk.sv
rtl/chk/rn_wbsched_chk.sv
dv/tb/rn_fp_ref.c
dv/unit/fpu/rn_fpu_tb.sv
