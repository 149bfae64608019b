# RESET RELEASE
# The reset net is buffered by the time placement ends, so its release is
# timed from here on with the same budget as the data inputs.
set reset_port [get_ports rst_n]
unset_path_exceptions -from $reset_port
set_input_delay -clock clk -max 500 $reset_port
set_input_delay -clock clk -min 50 $reset_port
