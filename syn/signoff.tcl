proc corner_power { corner } {
  set keys(-corner) $corner
  return [lindex [sta::design_power [sta::parse_scene keys]] 3]
}

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# size
puts $report [format "area_um2 %s" [sta::format_area [rsz::design_area] 1]]
puts $report [format "utilization_pct %.1f" [expr {100.0 * [rsz::utilization]}]]

# timing per corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack $min_max -corner $corner]
    set total [sta::total_negative_slack $min_max -corner $corner]
    puts $report [format "%s_wns_ps %s %.1f" $check $corner $worst]
    puts $report [format "%s_tns_ps %s %.1f" $check $corner $total]
  }
  puts $report [format "power_mw %s %.3f" $corner [expr {1000.0 * [corner_power $corner]}]]
}

# Reset recovery is reported on its own, because the synchronized core reset
# of a unit drives only its entry register and a miss there would otherwise
# hide among the setup paths.
foreach corner $::env(CORNERS) {
  set worst [find_timing_paths -path_delay max -path_group asynchronous -corner $corner \
    -group_path_count 1]
  if { [llength $worst] == 0 } {
    puts $report "recovery_wns_ps $corner none"
  } else {
    puts $report [format "recovery_wns_ps %s %.1f" $corner [get_property [lindex $worst 0] slack]]
  }
}

# the block's own ports, timed by name
source [file join $::env(HWK_ROOT) syn block_ports.tcl]
set block_inputs {}
foreach port [all_inputs -no_clocks] {
  if { $::env(DESIGN_NAME) eq "hwk_top" || [is_block_port $::env(DESIGN_NAME) [get_full_name $port]] } {
    lappend block_inputs $port
  }
}
set block_outputs {}
foreach port [all_outputs] {
  if { $::env(DESIGN_NAME) eq "hwk_top" || [is_block_port $::env(DESIGN_NAME) [get_full_name $port]] } {
    lappend block_outputs $port
  }
}
puts $report "block_inputs [llength $block_inputs]"
puts $report "block_outputs [llength $block_outputs]"
foreach {side ports direction} [list input $block_inputs -from output $block_outputs -to] {
  if { [llength $ports] == 0 } {
    continue
  }
  foreach {check min_max corner} {setup max WC hold min BC} {
    set worst [find_timing_paths -path_delay $min_max $direction $ports -corner $corner \
      -group_path_count 1]
    if { [llength $worst] == 0 } {
      puts $report "block_${side}_${check}_wns_ps $corner none"
    } else {
      puts $report [format "block_%s_%s_wns_ps %s %.1f" $side $check $corner \
        [get_property [lindex $worst 0] slack]]
    }
  }
}

# paths from an input port straight to an output port
set feedthrough [find_timing_paths -path_delay max -from [all_inputs -no_clocks] \
  -to [all_outputs] -group_path_count 1000 -endpoint_path_count 1]
puts $report "feedthrough_paths [llength $feedthrough]"

# clock insertion delay
# Arrivals at the register clock pins are taken late for the slow corner and
# early for the fast one. The reference pin of the port delays is read back
# from the run's own SDC.
set insertion(WC) {}
set insertion(BC) {}
foreach pin [all_registers -clock clk_core -edge_triggered -clock_pins] {
  if { [string match fake* [get_property [get_cells -of_objects $pin] ref_name]] } {
    continue
  }
  lappend insertion(WC) [get_property $pin arrival_max_rise]
  lappend insertion(BC) [get_property $pin arrival_min_rise]
}
puts $report "clock_sinks [llength $insertion(WC)]"
foreach corner {WC BC} {
  set delays [lsort -real $insertion($corner)]
  set total 0.0
  foreach delay $delays {
    set total [expr {$total + $delay}]
  }
  puts $report [format "insertion_min_ps %s %.1f" $corner [lindex $delays 0]]
  puts $report [format "insertion_mean_ps %s %.1f" $corner [expr {$total / [llength $delays]}]]
  puts $report [format "insertion_max_ps %s %.1f" $corner [lindex $delays end]]
}

set sdc_file [open $::env(RESULTS_DIR)/6_1_fill.sdc]
set sdc_text [read $sdc_file]
close $sdc_file
if { [regexp -- {-reference_pin \[get_pins \{([^\}]+)\}\]} $sdc_text -> reference_name] } {
  set reference_pin [get_pins $reference_name]
  puts $report [format "reference_insertion_ps WC %.1f" [get_property $reference_pin arrival_max_rise]]
  puts $report [format "reference_insertion_ps BC %.1f" [get_property $reference_pin arrival_min_rise]]
}

# Signal nets with two or more pins and no routed wire are counted here,
# because the finish step itself reports only a routed or unrouted design.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report
