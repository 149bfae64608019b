lassign $argv top file_list sdc_file out_dir threads
set lib_files [lrange $argv 5 end]
set build [regsub {^build_} [file rootname [file tail $file_list]] ""]
source [file join [file dirname [info script]] synth_report.tcl]

# SOURCES
# Read a .f list as the simulators do: +define+, -f and one file a line.
proc read_file_list {path files_var defines_var} {
  upvar $files_var files
  upvar $defines_var defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach word [regsub -all -line {//.*$} $text ""] {
    if {[string match "+define+*" $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[info exists nested]} {
      unset nested
      read_file_list $word files defines
    } else {
      lappend files $word
    }
  }
}

set sources {}
set defines {}
read_file_list $file_list sources defines

# LIBRARIES
read_liberty {*}$lib_files
set_thread_count $threads

# DESIGN
set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options -ignore_assertions {*}$sources

# Registers keep their own polarity so that the netlist can be proved
# register by register against the RTL.
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_n

# The register file is flops with many ports and is larger than the
# default memory limit.
set_memory_limit 32768

read_sdc $sdc_file

# The inner stages guide the equivalence checker and leave the netlist as it is.
synthesize -effort medium -stages $out_dir/stages

# OUTPUTS
file mkdir $out_dir
write_netlist $out_dir/$top.v
write_synth_report $out_dir $top $build [get_property [get_clocks clk] period]
