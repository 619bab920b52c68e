`include "hwk_assert.svh"

module hwk_code_jump
  import hwk_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  lfsr_state_t   [LfsrW-1:0] jump_row_i,
    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  lfsr_state_t               req_state_i,
    input  period_count_t             req_count_i,
    output logic                      result_valid_o,
    output lfsr_state_t               result_state_o
);

  logic          busy_q;
  logic          busy_d;
  lfsr_state_t   state_q;
  lfsr_state_t   state_d;
  period_count_t count_q;
  period_count_t count_d;
  logic          result_valid_q;
  logic          result_valid_d;
  lfsr_state_t   product;

  // one matrix-vector product per cycle
  always_comb begin
    for (int unsigned r = 0; r < LfsrW; r++) begin
      product[r] = ^(jump_row_i[r] & state_q);
    end
  end

  assign req_ready_o = !busy_q;

  always_comb begin
    busy_d = busy_q;
    state_d = state_q;
    count_d = count_q;
    result_valid_d = 1'b0;

    if (req_valid_i && req_ready_o) begin
      busy_d  = 1'b1;
      state_d = req_state_i;
      count_d = req_count_i;
    end else if (busy_q) begin
      if (count_q == '0) begin
        busy_d = 1'b0;
        result_valid_d = 1'b1;
      end else begin
        state_d = product;
        count_d = count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      state_q <= '0;
      count_q <= '0;
      result_valid_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
      state_q <= state_d;
      count_q <= count_d;
      result_valid_q <= result_valid_d;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_state_o = state_q;

  `HWK_ASSERT(req_hold_a, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_state_i)
                          && $stable(req_count_i), clk_i, rst_ni)
  `HWK_ASSERT(result_idle_a, result_valid_o |-> !busy_q, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ctrl_known_a, {busy_q, result_valid_q}, clk_i, rst_ni)

endmodule
