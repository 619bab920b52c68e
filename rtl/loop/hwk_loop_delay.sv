module hwk_loop_delay #(
    parameter type data_t = logic [7:0],
    parameter int unsigned Stages = 1
) (
    input  logic  clk_i,
    input  data_t data_i,
    output data_t data_o
);

  data_t stage_q[Stages];

  always_ff @(posedge clk_i) begin
    stage_q[0] <= data_i;
    for (int unsigned k = 1; k < Stages; k++) begin
      stage_q[k] <= stage_q[k-1];
    end
  end

  assign data_o = stage_q[Stages-1];

endmodule
