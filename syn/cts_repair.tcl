# Every input from another unit must hold against a budget that is 50 ps before the edge, so
# each needs about 80 ps of delay at the fast corner. In a unit with many input bits that takes
# more buffers than the 20% of the design that the flow's own repair after the clock tree
# allows, and that repair stops with an error. The repair runs here in its place with a
# larger cap.
repair_timing_helper -max_buffer_percent 100

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the repair of the clock tree step: $msg"
}
check_placement -verbose
