# CLOCK
# ASAP7 libraries count time in picoseconds.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min -25

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# ASYNCHRONOUS RESET
# rst_n gets no port delay here and is left untimed until placement, because
# its net has no buffer tree before then. The layout adds its delays once the
# tree is built (syn/pnr/reset_timing.tcl).
set_false_path -from [get_ports rst_n]
