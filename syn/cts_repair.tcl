# Every input from another unit must hold against a budget that is 50 ps before the edge, so
# each needs about 80 ps of delay at the fast corner. In a unit with many input bits that takes
# more buffers than the 20% of the design that the flow's own repair after the clock tree
# allows, and that repair stops with an error. The repair runs here in its place with a
# larger cap. The platform's hold buffers (HB1xp67 to HB4xp67), which the platform leaves
# unused with every other cell of fractional drive, are allowed for this repair alone,
# because HB4xp67 gives about 35 ps at the fast corner where BUFx2 gives 13 ps.
set hold_cells {HB1xp67_ASAP7_75t_R HB2xp67_ASAP7_75t_R HB3xp67_ASAP7_75t_R HB4xp67_ASAP7_75t_R}
unset_dont_use $hold_cells
repair_timing_helper -max_buffer_percent 100
set_dont_use $hold_cells

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the repair of the clock tree step: $msg"
}
check_placement -verbose
