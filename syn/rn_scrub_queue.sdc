# CLOCK
# ASAP7 libraries count time in picoseconds.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# The candidates come from the ports' registered error events through the
# event fields, and the ready from the register file's flush copy.
set input_delay_max 300
set input_delay_min 50
set output_delay_max 300
set output_delay_min -25

set data_inputs [get_ports {err_que_* prf_que_scrub_ready}]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# ASYNCHRONOUS RESET
# rst_n is left untimed before placement, as in the cluster's constraints.
set_false_path -from [get_ports rst_n]
