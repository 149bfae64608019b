# Summary report of a synthesis run, written after synthesize or after
# link_design -as_written on a netlist.

# NAMES
# A unit is the instance path up to the first instance named u_*, so that
# g_alu[0].g_branch.u_alu and u_mdu.u_div both fall into their ports' unit.
proc unit_of {name} {
  set path {}
  foreach level [split [lindex [split $name /] 0] .] {
    lappend path $level
    if {[string match "u_*" $level]} {
      return [join $path .]
    }
  }
  if {[llength $path] == 1} {
    return ports
  }
  return [lindex $path 0]
}

# A path group drops the bit indexes below the unit, cell tags and pins, so
# that the bits of one bus count as one path.
proc group_of {name} {
  set name [lindex [split $name /] 0]
  regsub {\$_.*$} $name "" name
  set unit [unit_of $name]
  if {$unit eq "ports"} {
    set unit ""
  }
  set rest [string range $name [string length $unit] end]
  regsub -all {\[[0-9]+\]} $rest {[*]} rest
  return $unit$rest
}

proc read_lines {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return [split $text "\n"]
}

proc figure_from {path key} {
  foreach line [read_lines $path] {
    if {[lindex $line 0] eq $key} {
      return [lindex $line end]
    }
  }
  error "no '$key' line in $path"
}

# ENDPOINTS
# Register data pins and output ports, each with its setup slack.
proc collect_endpoints {} {
  set endpoints {}
  foreach pin [concat [all_registers -data_pins] [all_outputs]] {
    set slack [get_property $pin slack_max]
    if {$slack < 1e29} {
      lappend endpoints [list [get_full_name $pin] $slack $pin]
    }
  }
  return [lsort -real -index 1 $endpoints]
}

# Paths of report_checks -format end, as {end slack start} lists.
proc parse_end_report {path} {
  set paths {}
  foreach line [read_lines $path] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
      lappend paths [list $end $slack $start]
    } elseif {[string trim $line] eq "no path is found"} {
      # A unit whose registers are all fed from ports has no register path.
      continue
    } elseif {[string trim $line] ne ""} {
      error "unparsed line in $path: $line"
    }
  }
  return $paths
}

# Distinct path groups to these ends, worst first, as
# {slack start-group end-group start end} lists.
proc distinct_paths {out_dir from ends limit} {
  set scratch $out_dir/unit_paths.txt
  report_checks -from $from -to $ends -path_count 300 -format end > $scratch
  set seen {}
  set kept {}
  foreach path [parse_end_report $scratch] {
    lassign $path end slack start
    set key "[group_of $start] [group_of $end]"
    if {[dict exists $seen $key]} {
      continue
    }
    dict set seen $key 1
    lappend kept [list $slack [group_of $start] [group_of $end] $start $end]
    if {[llength $kept] == $limit} {
      break
    }
  }
  file delete $scratch
  return $kept
}

proc write_synth_report {out_dir top build period} {
  set results $out_dir/results.txt
  set estimate $out_dir/estimate.txt
  report_results > $results
  report_estimate -path_count 4 > $estimate
  report_cell_usage > $out_dir/cells.txt

  set cells [figure_from $results cells]
  set registers [figure_from $results registers]
  set area [figure_from $results area]
  set worst [worst_slack -max]
  set total [total_negative_slack -max]

  set estimate_slack {}
  foreach line [read_lines $estimate] {
    if {[regexp {^Path from .* slack (\S+)$} $line -> slack]} {
      if {$estimate_slack eq "" || $slack < $estimate_slack} {
        set estimate_slack $slack
      }
    }
  }
  if {$estimate_slack eq ""} {
    error "no path in $estimate"
  }

  # Endpoints by unit
  set units {}
  set failing_total 0
  set endpoints [collect_endpoints]
  foreach endpoint $endpoints {
    lassign $endpoint name slack pin
    set unit [unit_of $name]
    if {![dict exists $units $unit]} {
      dict set units $unit [dict create worst $slack failing 0 pins {}]
    }
    set entry [dict get $units $unit]
    dict lappend entry pins $pin
    if {$slack < 0} {
      dict incr entry failing
      incr failing_total
    }
    dict set units $unit $entry
  }
  set order {}
  foreach unit [dict keys $units] {
    lappend order [list $unit [dict get $units $unit worst]]
  }
  set order [lsort -real -index 1 $order]

  # Paths by unit, from registers and from input ports
  set registers_from [all_registers -clock_pins]
  set inputs_from [delete_from_list [all_inputs] [get_ports clk]]
  set all_paths {}
  set full_report $out_dir/paths.txt
  set channel [open $full_report w]
  close $channel
  foreach item $order {
    set unit [lindex $item 0]
    set ends [dict get $units $unit pins]
    set from_registers [distinct_paths $out_dir $registers_from $ends 5]
    set from_inputs [distinct_paths $out_dir $inputs_from $ends 3]
    if {[llength $from_registers] + [llength $from_inputs] == 0} {
      error "no timed path to unit $unit"
    }
    dict set units $unit registers $from_registers
    dict set units $unit inputs $from_inputs
    foreach path [concat $from_registers $from_inputs] {
      lappend all_paths [linsert $path 0 $unit]
    }
    if {[llength $from_registers] > 0} {
      report_checks -from $registers_from -to [lindex $from_registers 0 4] >> $full_report
    }
  }
  set all_paths [lsort -real -index 1 $all_paths]

  # Report
  set channel [open $out_dir/report.txt w]
  puts $channel "SUMMARY"
  puts $channel [format "%-28s %s" design $top]
  puts $channel [format "%-28s %s" build $build]
  puts $channel [format "%-28s %s ps" "clock period" $period]
  puts $channel [format "%-28s %.1f ps" "worst slack" $worst]
  puts $channel [format "%-28s %.1f ps" "total negative slack" $total]
  puts $channel [format "%-28s %d of %d" "failing endpoints" $failing_total [llength $endpoints]]
  puts $channel [format "%-28s %.1f ps" "layout estimate slack" $estimate_slack]
  puts $channel [format "%-28s %s" cells $cells]
  puts $channel [format "%-28s %s" registers $registers]
  puts $channel [format "%-28s %s um2" area $area]
  puts $channel ""
  puts $channel "Worst slack is the setup timing of the netlist with an ideal clock and"
  puts $channel "wires estimated by fan-out. Nets that synthesis leaves to layout (FLOW-045)"
  puts $channel "count as buffered, and every other net is timed as synthesis left it. The"
  puts $channel "layout estimate adds wires, clock tree, port buffers and the buffers that"
  puts $channel "layout is expected to build, as synthesis models them."
  puts $channel "Bit indexes below the unit are folded to \[*\], so each line stands for the"
  puts $channel "worst bit of its start and end registers."
  puts $channel ""

  puts $channel "WORST SLACK BY UNIT"
  puts $channel [format "%-32s %10s %10s %10s" unit "slack ps" failing endpoints]
  foreach item $order {
    set unit [lindex $item 0]
    puts $channel [format "%-32s %10.1f %10d %10d" $unit [dict get $units $unit worst] \
      [dict get $units $unit failing] [llength [dict get $units $unit pins]]]
  }
  puts $channel ""

  puts $channel "WORST PATHS"
  foreach path [lrange $all_paths 0 19] {
    lassign $path unit slack start end
    puts $channel [format "%9.1f  %-24s %s -> %s" $slack $unit $start $end]
  }
  puts $channel ""

  puts $channel "WORST PATHS BY UNIT"
  foreach item $order {
    set unit [lindex $item 0]
    puts $channel $unit
    foreach kind {registers inputs} {
      foreach path [dict get $units $unit $kind] {
        lassign $path slack start end
        puts $channel [format "  %9.1f  %s -> %s" $slack $start $end]
      }
    }
  }
  puts $channel ""

  puts $channel "CELL USAGE"
  foreach line [read_lines $out_dir/cells.txt] {
    if {![string match "#*" $line]} {
      puts $channel $line
    }
  }
  close $channel

  puts "RN_FIGURE synth_wns_ps [format %.1f $worst] ps"
  puts "RN_FIGURE synth_estimate_wns_ps [format %.1f $estimate_slack] ps"
  puts "RN_FIGURE synth_cells $cells cells"
}
