# PLACED FIGURES
# Written after detailed placement, and again after the timing repair of a
# build that stops at placement, from the parasitics that placement
# estimates. The setup slack is given both without and with the reset release.
source $::env(RN_SYN_DIR)/pnr/logic_cells.tcl

set report [open $::env(REPORTS_DIR)/placed.txt w]
set block [ord::get_db_block]

puts $report "cells [logic_cell_count $block]"

# Data paths first, with the reset left untimed as in synthesis
set_false_path -from [get_ports rst_n]
foreach corner $::env(CORNERS) {
  puts $report "setup_wns_data_$corner [worst_slack -max -corner $corner]"
}

source $::env(RN_SYN_DIR)/pnr/reset_timing.tcl

foreach corner $::env(CORNERS) {
  puts $report "setup_wns_$corner [worst_slack -max -corner $corner]"
  puts $report "setup_tns_$corner [total_negative_slack -max -corner $corner]"
}
puts $report "setup_failing_endpoints [sta::endpoint_violation_count max]"
close $report

# WORST PATHS
set paths [open $::env(REPORTS_DIR)/placed_paths.rpt w]
close $paths
report_checks -path_delay max -corner [lindex $::env(CORNERS) 0] -group_path_count 30 \
  -endpoint_path_count 1 -format end >> $::env(REPORTS_DIR)/placed_paths.rpt
report_checks -path_delay max -corner [lindex $::env(CORNERS) 0] -group_path_count 3 \
  -fields {fanout cap slew} -digits 1 >> $::env(REPORTS_DIR)/placed_paths.rpt
