module tb_top;
  `include "hwk_top_harness.svh"
  `include "top_tests.svh"

  initial run_bench("regs", 3_000_000, 1'b0);
endmodule
