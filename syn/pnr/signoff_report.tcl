source $::env(RN_SYN_DIR)/pnr/logic_cells.tcl

set report [open $::env(REPORTS_DIR)/signoff.txt w]
set block [ord::get_db_block]

# CELLS
puts $report "cells [logic_cell_count $block]"

# ROUTING
# A signal net with two or more pins and no wire is left unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND} && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
}
puts $report "unrouted_nets $unrouted"

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count 0
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  foreach line [split [read $channel] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr drc_count
    }
  }
  close $channel
  puts $report "drc_violations $drc_count"
}

# TIMING
foreach corner $::env(CORNERS) {
  puts $report "setup_wns_$corner [worst_slack -max -corner $corner]"
  puts $report "hold_wns_$corner [worst_slack -min -corner $corner]"
}
close $report
