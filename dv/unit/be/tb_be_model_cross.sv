// the model bench with one extra register on every crossing between the parts
module tb_be_model_cross;

  tb_be_model #(.CrossStages(1)) u_bench ();

endmodule
