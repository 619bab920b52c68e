module tb_loops_l2;
  `include "hwk_top_harness.svh"
  `include "loops_common.svh"
  `include "loops_l2_tests.svh"
  `include "loops_pull_in.svh"

  task automatic run_test();
    case (test_name)
      "l2_lock": test_l2_lock();
      "l2_pull_in": test_l2_pull_in();
      "l2_aid_switch": test_l2_aid_switch();
      "l2_code_bias": test_l2_code_bias();
      "tec": test_tec();
      "scint": test_scint();
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase
  endtask

  initial begin
    align_l1_only = 1'b1;
    run_bench("l2_lock", 20_000_000, 1'b1);
  end
endmodule
