# Maps the small FIFO hwk_fifo_sync onto the slow-corner RVT cells, so that
# the gate rewrite of syn/gate_netlist.tcl can be checked against the RTL on a
# unit with asynchronously reset flops, enabled flops and a counter. The
# module is renamed hwk_fifo_sync_mapped to sit beside the RTL in one bench.
# Writes GATE_UNIT_OUT.
yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]]
set abc_libs {}
foreach lib $libs {
  lappend abc_libs -liberty $lib
}

read_slang -D SYNTHESIS +incdir+$::env(HWK_ROOT)/rtl/common \
  $::env(HWK_ROOT)/rtl/common/hwk_fifo_sync.sv --top hwk_fifo_sync
synth -top hwk_fifo_sync -flatten
dfflibmap -liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
abc {*}$abc_libs
opt_clean
stat
yosys rename hwk_fifo_sync hwk_fifo_sync_mapped
write_verilog -noattr $::env(GATE_UNIT_OUT)
