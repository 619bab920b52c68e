module tb_acq_track;
  `include "hwk_top_harness.svh"
  `include "acq_tests.svh"
  `include "acq_track_tests.svh"
  `include "acq_cm_tests.svh"

  task automatic run_test();
    case (test_name)
      "acq_track": test_acq_track();
      "acq_latches": test_acq_latches();
      "acq_cm_checks": test_acq_cm_checks();
      "acq_cm_l1": test_acq_cm_l1();
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase
  endtask

  initial run_bench("acq_track", 20_000_000, 1'b1);
endmodule
