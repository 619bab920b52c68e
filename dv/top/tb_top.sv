module tb_top;
  `include "hwk_top_harness.svh"
  `include "acq_tests.svh"
  `include "host_error_tests.svh"
  `include "strobe_tests.svh"
  `include "top_tests.svh"

  initial run_bench("regs", 3_000_000, 1'b0);
endmodule
