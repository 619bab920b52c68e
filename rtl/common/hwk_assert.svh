`ifndef HWK_ASSERT_SVH
`define HWK_ASSERT_SVH

// concurrent checks are compiled out for synthesis and for yosys elaboration
`ifndef SYNTHESIS
`define HWK_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

`define HWK_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (!$isunknown(sig))) \
    else $error("assertion %m failed: unknown value");

`define HWK_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define HWK_ASSERT(name, prop, clk, rst_n)
`define HWK_ASSERT_KNOWN(name, sig, clk, rst_n)
`define HWK_COVER(name, prop, clk, rst_n)
`endif

`endif
