rtl/rn_pkg.sv
rtl/rn_port_stage.sv
rtl/rn_adder.sv
rtl/rn_csa_tree.sv
rtl/rn_mul.sv
rtl/rn_div.sv
rtl/rn_mdu_pkg.sv
rtl/rn_mdu_issue.sv
rtl/rn_mdu_exec.sv
rtl/rn_mdu.sv
rtl/rn_wbsched.sv
rtl/rn_std.sv
rtl/chk/rn_mdu_chk.sv
rtl/chk/rn_mdu_issue_chk.sv
rtl/chk/rn_mdu_exec_chk.sv
rtl/chk/rn_wbsched_chk.sv
rtl/chk/rn_std_chk.sv
dv/unit/mdu/rn_mdu_tb.sv
