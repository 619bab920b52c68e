source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

# Recovery and removal are left out until placement, because the reset nets
# are still unbuffered and would swamp the report.
sta::set_recovery_removal_checks_enabled 0

set corner WC
set path_count 30
set report_file $::env(REPORTS_DIR)/timing_wc.rpt
set table_file $::env(REPORTS_DIR)/timing_wc_paths.txt

proc register_name { pin_name } {
  regsub {/[^/]+$} $pin_name {} name
  regsub {\$.*$} $name {} name
  regsub -all {\\} $name {} name
  regsub -all {\[[0-9]+\]$} $name {} name
  return $name
}

proc unit_of { name } {
  if { [string match {u_be.u_lock.*} $name] } {
    return lock
  }
  if { [regexp {^u_([a-z]+)\.} $name -> unit] } {
    return $unit
  }
  return top
}

# cell outputs after the launching register
proc cell_levels { path } {
  set levels 0
  foreach point [lrange [get_property $path points] 1 end] {
    set pin [get_property $point pin]
    set name [get_full_name $pin]
    if { [get_property $pin direction] == "output" && [string first / $name] >= 0 } {
      incr levels
    }
  }
  return $levels
}

# design size
set cells [get_cells *]
set macros [get_cells -quiet -filter "ref_name =~ fake*" *]
set area 0.0
foreach cell $cells {
  set area [expr { $area + [get_property [get_property $cell liberty_cell] area] }]
}

set out [open $report_file w]
puts $out "cells [llength $cells]"
puts $out "macros [llength $macros]"
puts $out [format "area_um2 %.1f" $area]

# worst setup slack per clock
foreach clock {clk_core clk_sample} {
  if { [llength [get_clocks -quiet $clock]] == 0 } {
    puts $out "wns $clock none"
    continue
  }
  set worst [find_timing_paths -path_delay max -group_path_count 1 -corner $corner \
    -path_group $clock]
  if { [llength $worst] == 0 } {
    puts $out "wns $clock none"
  } else {
    puts $out [format "wns %s %.1f" $clock [get_property [lindex $worst 0] slack]]
  }
}

# failing endpoints by unit
set failing [find_timing_paths -path_delay max -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0 -corner $corner]
array set unit_fails {}
array set unit_worst {}
foreach path $failing {
  set unit [unit_of [register_name [get_full_name [get_property $path endpoint]]]]
  set slack [get_property $path slack]
  incr unit_fails($unit)
  if { ![info exists unit_worst($unit)] || $slack < $unit_worst($unit) } {
    set unit_worst($unit) $slack
  }
}
puts $out "failing_endpoints [llength $failing]"
foreach unit [lsort [array names unit_fails]] {
  puts $out [format "unit %s endpoints %d worst %.1f" $unit $unit_fails($unit) $unit_worst($unit)]
}
close $out
report_tns -digits 1 >> $report_file

# worst paths, one per register pair, and the worst pair of every unit
set table [open $table_file w]
set paths [find_timing_paths -path_delay max -group_path_count 5000 -endpoint_path_count 1 \
  -sort_by_slack -corner $corner]
array set seen {}
array set unit_seen {}
set worst_endpoints {}
foreach path $paths {
  set start [register_name [get_full_name [get_property $path startpoint]]]
  set end [register_name [get_full_name [get_property $path endpoint]]]
  set unit [unit_of $end]
  if { [info exists seen($start,$end)] } {
    continue
  }
  set seen($start,$end) 1
  if { [llength $worst_endpoints] >= $path_count && [info exists unit_seen($unit)] } {
    continue
  }
  set unit_seen($unit) 1
  lappend worst_endpoints [get_property $path endpoint]
  puts $table [format "%-6s %8.1f %3d %s -> %s" $unit [get_property $path slack] \
    [cell_levels $path] $start $end]
}
close $table

# full paths for the same pairs
set full [open $::env(REPORTS_DIR)/timing_wc_full.rpt w]
close $full
foreach endpoint $worst_endpoints {
  report_checks -path_delay max -corner $corner -fields {fanout} -digits 1 \
    -to $endpoint >> $::env(REPORTS_DIR)/timing_wc_full.rpt
}
report_checks -path_delay min -group_path_count 10 -corner BC -digits 1 \
  > $::env(REPORTS_DIR)/timing_bc_hold.rpt
check_setup -verbose > $::env(REPORTS_DIR)/timing_check_setup.rpt

puts [exec cat $report_file]
puts [exec cat $table_file]

# outputs not driven straight from a register, through buffers and inverters at most
# (the library flops have only an inverted output)
proc output_driver { port } {
  set path [find_timing_paths -path_delay max -to $port -corner WC]
  if { [llength $path] == 0 } {
    return constant
  }
  set points [get_property $path points]
  if { [get_property [get_property [lindex $points 0] pin] is_port] } {
    return port
  }
  foreach point [lrange $points 2 end] {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] || [get_property $pin direction] != "output" } {
      continue
    }
    set master [get_property [get_cells -of_objects $pin] ref_name]
    if { ![string match BUF* $master] && ![string match INV* $master] } {
      return logic
    }
  }
  return register
}

set outputs_file [open $::env(REPORTS_DIR)/unregistered_outputs.txt w]
foreach port [all_outputs] {
  set driver [output_driver $port]
  if { $driver == "logic" || $driver == "port" } {
    puts $outputs_file "[get_full_name $port] $driver"
  }
}

# paths from an input port straight to an output port
foreach path [find_timing_paths -path_delay max -from [all_inputs -no_clocks] \
                -to [all_outputs] -group_path_count 1000 -endpoint_path_count 1] {
  set start [get_property [get_property [lindex [get_property $path points] 0] pin] full_name]
  puts $outputs_file "[get_full_name [get_property $path endpoint]] input $start"
}
close $outputs_file
