# CLOCK
# ASAP7 libraries count time in picoseconds.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# The operands arrive through the FP port's operand bypass mux in EX1, so
# their input delay stands for that mux. The op, record and kill fields come
# from the port's EX1 flops, the slot table and the kill and flush copies.
# The take-back is formed from the FP partition's grant late in its select
# cycle and only reaches the claim flop and the give-back.
set operand_delay_max 600
set control_delay_max 80
set taken_delay_max 1500
set input_delay_min 50

# The result and the record pass the port's R1 mux, and the claim, launch and
# last cycle the write-slot table and bus logic, before their flops.
set output_delay_max 200
set output_delay_min -25

set operand_inputs [get_ports {fpu_fdiv_src1_ex* fpu_fdiv_src2_ex*}]
set taken_inputs [get_ports fpu_fdiv_slot_taken]
set control_inputs [get_ports {fpu_fdiv_valid_ex fpu_fdiv_start_ex fpu_fdiv_kill_ex \
    fpu_fdiv_thread_ex* fpu_fdiv_op_ex* fpu_fdiv_dest_tag_ex* fpu_fdiv_rob_idx_ex* \
    fpu_fdiv_idx_ex* fpu_fdiv_part_ex fpu_fdiv_br_mask_ex* fpu_fdiv_mcheck_ex \
    wbs_fdiv_slot_busy* rob_all_flush* rcv_all_kill_mask* rcv_all_clear_mask*}]

set_input_delay -clock clk -max $operand_delay_max $operand_inputs
set_input_delay -clock clk -max $control_delay_max $control_inputs
set_input_delay -clock clk -max $taken_delay_max $taken_inputs
set_input_delay -clock clk -min $input_delay_min $operand_inputs
set_input_delay -clock clk -min $input_delay_min $control_inputs
set_input_delay -clock clk -min $input_delay_min $taken_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $operand_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $control_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $taken_inputs
set_load 2 [all_outputs]

# ASYNCHRONOUS RESET
# rst_n is left untimed before placement, as in the cluster's constraints.
set_false_path -from [get_ports rst_n]
