# Rewrites a mapped netlist as plain gates and flops for Verilator, using the
# functions of the slow-corner RVT Liberty files in place of the cell models.
# The memory macros stay as instances, so dv/gate/hwk_fakeram_model.sv
# supplies them. Reads GATE_NETLIST_IN, GATE_NETLIST_OUT and optionally
# GATE_TOP (hwk_top unless given) from the environment.
yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set netlist_in $::env(GATE_NETLIST_IN)
set netlist_out $::env(GATE_NETLIST_OUT)
set top hwk_top
if {[info exists ::env(GATE_TOP)]} {
  set top $::env(GATE_TOP)
}

# cell functions
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]] {
  read_liberty -ignore_miss_func $lib
}

# memory macros
read_verilog -sv $::env(HWK_ROOT)/syn/fakeram_blackbox.sv

read_verilog $netlist_in
hierarchy -check -top $top
flatten -noscopeinfo
opt_clean -purge
stat
write_verilog -noattr $netlist_out
