module tb_acq_engine;

  tb_acq_smoke #(.UseEngine(1'b1)) u_bench ();

endmodule
