module tb_loops_l1;
  `include "hwk_top_harness.svh"
  `include "loops_common.svh"
  `include "loops_l1_tests.svh"

  task automatic run_test();
    case (test_name)
      "steady": test_steady();
      "code_bias": test_code_bias();
      "cn0": test_cn0();
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase
  endtask

  initial begin
    align_l1_only = 1'b1;
    run_bench("steady", 20_000_000, 1'b1);
  end
endmodule
