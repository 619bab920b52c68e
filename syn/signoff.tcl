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
