module tb_l2_handover;
  `include "hwk_top_harness.svh"
  `include "handover_tests.svh"
  `include "handover_trials.svh"

  initial begin
    align_l1_only = 1'b1;
    run_bench("handover", 400_000_000, 1'b1);
  end
endmodule
