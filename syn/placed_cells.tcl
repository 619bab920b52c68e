# Runs as the detailed placement hook, or alone on 3_place.odb through make run.
if { [catch { ord::get_db_block } block] || $block eq "NULL" } {
  read_db $::env(RESULTS_DIR)/3_place.odb
  set block [ord::get_db_block]
}

# tap and filler cells are left out, so the count compares with synthesis
set cells 0
foreach inst [$block getInsts] {
  if { [string match *WELLTAP* [[$inst getMaster] getType]] || [[$inst getMaster] isFiller] } {
    continue
  }
  incr cells
}

set report [open $::env(REPORTS_DIR)/3_placed_cells.rpt w]
puts $report "placed_cells $cells"
close $report
