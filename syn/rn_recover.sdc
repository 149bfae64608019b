# CLOCK
# ASAP7 libraries count time in picoseconds.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# Error events, branch results and scrub results come from flops of the ports,
# rn_replay and the register files, so their budget is wire alone. APB inputs
# take the cluster's budget for its input ports.
set internal_delay_max 150
set apb_delay_max 500
set input_delay_min 50
set output_delay_max 300
set output_delay_min -25

set internal_inputs [get_ports {rob_all_flush* alu_rcv_result* rpl_all_cancel* port_rcv_err* prf_rcv_scrub_done* fprf_rcv_scrub_done*}]
set apb_inputs [get_ports {apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata*}]

set_input_delay -clock clk -max $internal_delay_max $internal_inputs
set_input_delay -clock clk -max $apb_delay_max $apb_inputs
set_input_delay -clock clk -min $input_delay_min $internal_inputs
set_input_delay -clock clk -min $input_delay_min $apb_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $internal_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $apb_inputs
set_load 2 [all_outputs]

# ASYNCHRONOUS RESET
# rst_n is left untimed before placement, as in the cluster's constraints.
set_false_path -from [get_ports rst_n]
