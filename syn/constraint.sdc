current_design $::env(DESIGN_NAME)

set core_period 1876
set sample_period 61095

# port budgets in ps
# Inside the block a unit's registered output reaches its port within
# output_budget of the clock at the unit's registers, the wire to the next
# unit takes wire_budget and the skew between clock trees built in separate
# runs takes skew_budget. The input logic up to the first register, setup
# included, gets the rest of the cycle. Every output holds for hold_budget
# after the edge at its own unit's registers. The unit that drives an input
# may have a tree up to skew_budget earlier than this unit's, so an input from
# another unit may change as early as hold_budget less skew_budget after the
# edge at this unit's registers.
set output_budget 300
set wire_budget 476
set skew_budget 100
set input_budget [expr {$core_period - $output_budget - $wire_budget - $skew_budget}]
set hold_budget 50
set input_hold [expr {$hold_budget - $skew_budget}]

# The block's own ports face an integrator whose AXI ready may depend on
# valid in the same cycle, so their inputs reach a register within
# top_input_budget of the clock edge and their outputs are valid within
# top_output_budget, both at the block's edge. The integrator holds every
# input for hold_budget. A unit that holds such ports is placed at the
# block's edge, and the route from its pins to the edge is given
# edge_wire_budget (about 0.2 mm with repeaters) out of both figures.
set top_input_budget 400
set top_output_budget 300
set edge_wire_budget 80
source [file join $::env(HWK_ROOT) syn block_ports.tcl]

# clocks
# The whole block names its core clock clk_core_i, and a unit or cut module
# names it clk_i. Only the block and the sample port have a sample clock.
set core_clock_port [get_ports -quiet clk_core_i]
if { [llength $core_clock_port] == 0 } {
  set core_clock_port [get_ports clk_i]
}
set sample_clock_port [get_ports -quiet clk_sample_i]

create_clock -name clk_core -period $core_period $core_clock_port
if { [llength $sample_clock_port] > 0 } {
  create_clock -name clk_sample -period $sample_period $sample_clock_port
}

# port reference
# The block's clock tree brings the core clock to the registers of every
# unit at one insertion delay, and the neighbouring units' registers that
# drive and take this unit's ports run on that same tree. A port budget is
# therefore measured from the clock at a register of the unit, named by
# -reference_pin, and not from the clock port. A fixed latency on a virtual
# clock cannot stand for the tree, because the tree at the fast corner is
# about half its delay at the slow corner. A figure taken from the slow tree
# would make every output hold far past the fast tree and would time the
# inputs at the fast corner later than they can change.
# Before the tree is built the reference pin and the registers share the
# ideal clock, and afterwards each corner takes the pin's own propagated
# arrival. syn/pnr_report.py fails a run whose reference pin is more than
# its tolerance from the mean insertion delay of the registers.
array set register_clock_pins {}
foreach pin [all_registers -clock clk_core -edge_triggered -clock_pins] {
  if { ![string match fake* [get_property [get_cells -of_objects $pin] ref_name]] } {
    set register_clock_pins([get_full_name $pin]) $pin
  }
}
set reference_pin $register_clock_pins([lindex [lsort [array names register_clock_pins]] 0])

# port groups
# An asynchronous reset from outside the block (rst_core_ni of the whole
# block, rst_sample_ni of the block and of the sample port) goes only to the
# asynchronous clear of a reset synchronizer, which takes its release on its
# own clock edge, so the port has no timing of its own. The core reset port of
# a unit or part is the synchronized core reset and drives only the reset
# entry register of that unit or part, so it is timed for setup as any other
# input.
if { $::env(DESIGN_NAME) eq "hwk_top" } {
  set async_resets [get_ports {rst_core_ni rst_sample_ni}]
} else {
  set async_resets [get_ports -quiet {rst_sample_ni}]
}
set sample_inputs [get_ports -quiet {l1_i_i* l1_q_i* l2_i_i* l2_q_i*}]

# The synchronized core reset leaves one synchronizer in hwk_top for every
# unit, so the skew of its release is paid once at that source, whose output
# must hold for hold_budget plus skew_budget. A unit's reset port keeps the
# hold budget. With the input hold budget, hold repair left the removal
# check at the register block's entry register 43 ps short.
set reset_inputs {}
if { $::env(DESIGN_NAME) ne "hwk_top" } {
  set reset_inputs [get_ports -quiet {rst_ni}]
}
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if { [lsearch -exact $sample_inputs $port] < 0 && [lsearch -exact $async_resets $port] < 0
       && [lsearch -exact $reset_inputs $port] < 0 } {
    lappend core_inputs $port
  }
}
set core_outputs [all_outputs]

# io delays
if { $::env(DESIGN_NAME) eq "hwk_top" } {
  set block_inputs $core_inputs
  set block_outputs $core_outputs
  set unit_inputs {}
  set unit_outputs {}
  set block_input_budget $top_input_budget
  set block_output_budget $top_output_budget
} else {
  set block_inputs {}
  set unit_inputs {}
  foreach port $core_inputs {
    if { [is_block_port $::env(DESIGN_NAME) [get_full_name $port]] } {
      lappend block_inputs $port
    } else {
      lappend unit_inputs $port
    }
  }
  set block_outputs {}
  set unit_outputs {}
  foreach port $core_outputs {
    if { [is_block_port $::env(DESIGN_NAME) [get_full_name $port]] } {
      lappend block_outputs $port
    } else {
      lappend unit_outputs $port
    }
  }
  set block_input_budget [expr {$top_input_budget - $edge_wire_budget}]
  set block_output_budget [expr {$top_output_budget - $edge_wire_budget}]
}

if { [llength $unit_inputs] > 0 } {
  set_input_delay -clock clk_core -reference_pin $reference_pin -max \
    [expr {$core_period - $input_budget}] $unit_inputs
  set_input_delay -clock clk_core -reference_pin $reference_pin -min $input_hold $unit_inputs
}
if { [llength $unit_outputs] > 0 } {
  set_output_delay -clock clk_core -reference_pin $reference_pin -max \
    [expr {$core_period - $output_budget}] $unit_outputs
  set_output_delay -clock clk_core -reference_pin $reference_pin -min \
    [expr {-$hold_budget}] $unit_outputs
}
if { [llength $block_inputs] > 0 } {
  set_input_delay -clock clk_core -reference_pin $reference_pin -max \
    [expr {$core_period - $block_input_budget}] $block_inputs
  set_input_delay -clock clk_core -reference_pin $reference_pin -min $hold_budget $block_inputs
}
if { [llength $block_outputs] > 0 } {
  set_output_delay -clock clk_core -reference_pin $reference_pin -max \
    [expr {$core_period - $block_output_budget}] $block_outputs
  set_output_delay -clock clk_core -reference_pin $reference_pin -min \
    [expr {-$hold_budget}] $block_outputs
}
if { [llength $reset_inputs] > 0 } {
  set_input_delay -clock clk_core -reference_pin $reference_pin -max \
    [expr {$core_period - $input_budget}] $reset_inputs
  set_input_delay -clock clk_core -reference_pin $reference_pin -min $hold_budget $reset_inputs
}
if { [llength $async_resets] > 0 } {
  set_false_path -from $async_resets
}
if { [llength $sample_inputs] > 0 } {
  set sample_input_budget $input_budget
  if { $::env(DESIGN_NAME) eq "hwk_top" } {
    set sample_input_budget $top_input_budget
  }
  set_input_delay -clock clk_sample -max [expr {$sample_period - $sample_input_budget}] $sample_inputs
  set_input_delay -clock clk_sample -min $hold_budget $sample_inputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# sample port crossings
# The two clocks are left related, not grouped as asynchronous, so that a
# crossing missing from the list below fails setup instead of going untimed.
if { [llength $sample_clock_port] > 0 } {
  set fifo_write_syncs [get_cells -hierarchical {*u_capture.u_pair_fifo.u_rd_ptr_sync.meta_q*}]
  set fifo_read_syncs [get_cells -hierarchical {*u_capture.u_pair_fifo.u_wr_ptr_sync.meta_q*}]
  set fifo_words [get_cells -hierarchical {*u_capture.u_pair_fifo.mem_q*}]

  # The clocks have no phase relation, so a hold check between them means
  # nothing. The receiving synchronizers take the place of the check.
  set_false_path -hold -from [get_clocks clk_sample] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_sample]

  # Gray pointer bits must arrive within one core period of each other, or
  # the synchronizer can catch two changing bits in one sample. A max delay
  # bounds the skew where a false path would not. The paths are named by
  # their synchronizers, because synthesis merges the top gray bit with the
  # equal binary bit.
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk_sample] -to $fifo_read_syncs
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk_core] -to $fifo_write_syncs

  # A fifo word is read combinationally in the core domain. It is written on
  # the same sample edge as the pointer that exposes it, and that pointer
  # takes two more core cycles through its synchronizer, so one core period
  # bounds the word with margin.
  set_max_delay $core_period -ignore_clock_latency -from $fifo_words -to [get_clocks clk_core]

  # The sample reset state crosses as a level held for many sample cycles
  # through a two-register synchronizer, and either value is safe in the
  # cycle it changes.
  set_false_path -from [get_clocks clk_sample] \
    -to [get_cells -hierarchical {*u_capture.u_sample_up_sync.meta_q*}]

  # The fifo write side is reset from the core reset through its own reset
  # synchronizer on the sample clock, which asserts asynchronously and
  # releases on a sample edge.
  set_false_path -from [get_clocks clk_core] \
    -to [get_cells -hierarchical {*u_capture.u_fifo_rst_sync.stage_q*}]
}
