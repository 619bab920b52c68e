# Writes the cell modules that yosys builds from the slow-corner RVT Liberty
# functions, the same set that syn/gate_netlist.tcl reads, to GATE_CELLS_OUT.
yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]] {
  read_liberty -ignore_miss_func $lib
}
write_verilog -noattr $::env(GATE_CELLS_OUT)
