# CLOCK
# ASAP7 libraries count time in picoseconds.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# The operands arrive through the FP port's operand bypass mux, which sits in
# EX1 ahead of this unit, so their input delay stands for that mux. The op
# and valid come straight from the RR stage flops.
set operand_delay_max 600
set control_delay_max 80
set input_delay_min 50

# The result passes the port's result mux before the R1 flops, so the output
# delay stands for that mux and the flop setup.
set output_delay_max 200
set output_delay_min -25

set operand_inputs [get_ports ex1_operand*]
set control_inputs [get_ports {ex1_valid ex1_op*}]

set_input_delay -clock clk -max $operand_delay_max $operand_inputs
set_input_delay -clock clk -max $control_delay_max $control_inputs
set_input_delay -clock clk -min $input_delay_min $operand_inputs
set_input_delay -clock clk -min $input_delay_min $control_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $operand_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $control_inputs
set_load 2 [all_outputs]

# ASYNCHRONOUS RESET
# rst_n is left untimed before placement, as in the cluster's constraints.
set_false_path -from [get_ports rst_n]
