`include "hwk_assert.svh"

module hwk_code_lfsr_gen
  import hwk_pkg::*;
  import hwk_code_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  lfsr_state_t poly_i,
    input  logic        load_i,
    input  lfsr_state_t load_state_i,
    input  logic        step_i,
    output logic        chip_o,
    output lfsr_state_t state_o
);

  lfsr_state_t state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (load_i) begin
      state_q <= load_state_i;
    end else if (step_i) begin
      state_q <= lfsr_step(state_q, poly_i);
    end
  end

  assign chip_o  = state_q[0];
  assign state_o = state_q;

  `HWK_ASSERT_KNOWN(ctrl_known_a, {load_i, step_i}, clk_i, rst_ni)

endmodule
