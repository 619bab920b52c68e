module tb_loops;
  `include "hwk_top_harness.svh"
  `include "loops_tests.svh"

  initial begin
    align_l1_only = 1'b1;
    run_bench("closed_loop", 20_000_000, 1'b1);
  end
endmodule
