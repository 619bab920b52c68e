module tb_loops;
  `include "hwk_top_harness.svh"
  `include "loops_common.svh"
  `include "loops_tests.svh"
  `include "loops_pull_in.svh"

  task automatic run_test();
    case (test_name)
      "closed_loop": test_closed_loop();
      "slip": test_slip();
      "epoch_before_dump": test_epoch_before_dump();
      "l2_pull_in": test_l2_pull_in();
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase
  endtask

  initial begin
    align_l1_only = 1'b1;
    run_bench("closed_loop", 20_000_000, 1'b1);
  end
endmodule
