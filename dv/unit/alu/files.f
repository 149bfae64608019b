rtl/rn_pkg.sv
rtl/rn_port_stage.sv
rtl/rn_adder.sv
rtl/rn_alu_exec.sv
rtl/rn_branch_unit.sv
rtl/rn_alu.sv
rtl/rn_bypass.sv
rtl/chk/rn_alu_chk.sv
rtl/chk/rn_bypass_chk.sv
dv/unit/alu/rn_alu_tb.sv
