`include "hwk_assert.svh"

module hwk_lock_delay #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  logic [Depth-1:0][Width-1:0] data_q;

  always_ff @(posedge clk_i) begin
    data_q[0] <= data_i;
    for (int unsigned k = 1; k < Depth; k++) begin
      data_q[k] <= data_q[k-1];
    end
  end

  assign data_o = data_q[Depth-1];

  `HWK_ASSERT(first_stage_a, data_q[0] == $past(data_i), clk_i, rst_ni)

endmodule
