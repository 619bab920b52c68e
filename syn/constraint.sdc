current_design $::env(DESIGN_NAME)

set core_period 1876
set sample_period 61095

# A unit synthesized alone names its core clock clk_i and may have no sample
# clock. Its ports face other units rather than pads, so they get a smaller
# io delay than the block's own ports.
set core_clock_port [get_ports -quiet clk_core_i]
set io_share 0.40
if { [llength $core_clock_port] == 0 } {
  set core_clock_port [get_ports clk_i]
  set io_share 0.20
}
set sample_clock_port [get_ports -quiet clk_sample_i]

# clocks
create_clock -name clk_core -period $core_period $core_clock_port
if { [llength $sample_clock_port] > 0 } {
  create_clock -name clk_sample -period $sample_period $sample_clock_port

  # The clocks are asynchronous, but the paths between them stay timed so that
  # the gray pointer and fifo data crossings can carry a max delay below.
  set_clock_groups -asynchronous -allow_paths \
    -group [get_clocks clk_core] \
    -group [get_clocks clk_sample]
}

# port groups
set sample_inputs [get_ports -quiet {l1_i_i l1_q_i l2_i_i l2_q_i rst_sample_ni}]
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if { [lsearch -exact $sample_inputs $port] < 0 } {
    lappend core_inputs $port
  }
}
set core_outputs [all_outputs]

# io delays
set_input_delay -clock clk_core -max [expr {$io_share * $core_period}] $core_inputs
set_input_delay -clock clk_core -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock clk_core -max [expr {$io_share * $core_period}] $core_outputs
set_output_delay -clock clk_core -min 0 $core_outputs
if { [llength $sample_inputs] > 0 } {
  set_input_delay -clock clk_sample -max [expr {0.40 * $sample_period}] $sample_inputs
  set_input_delay -clock clk_sample -min [expr {0.02 * $sample_period}] $sample_inputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# clock crossings
# Gray pointers must skew by less than one core period, or the receiver can
# see two bits change at once, so crossings get a max delay and no false path.
# The fifo words are read combinationally in the core domain and settle within
# the same bound, before the pointer that exposes them has been synchronized.
if { [llength $sample_clock_port] > 0 } {
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks clk_sample] -to [get_clocks clk_core]
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks clk_core] -to [get_clocks clk_sample]

  # single-bit levels through hwk_sync2 need no bound
  set_false_path -to [get_cells -hierarchical {*u_sample_run_sync.meta_q* *u_sample_up_sync.meta_q*}]
}
