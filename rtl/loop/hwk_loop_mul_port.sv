`include "hwk_assert.svh"

module hwk_loop_mul_port
  import hwk_loop_pkg::*;
#(
    parameter issue_mask_t Slots = '1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  issue_slot_t slot_i,
    input  mul_a_t      a_i,
    input  mul_b_t      b_i,
    output mul_req_t    req_o,
    input  mul_p_t      p_i,
    output logic        done_o,
    output mul_p_t      p_o
);

  // the operands must stay put from the start until the product issues in one of the slots
  logic pending_q;
  logic issue;
  logic [MulLatency-1:0] flight_q;
  logic done_q;
  mul_p_t p_q;

  assign issue = (start_i || pending_q) && Slots[slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      flight_q <= '0;
      done_q <= 1'b0;
    end else begin
      pending_q <= (start_i || pending_q) && !issue;
      flight_q  <= {flight_q[MulLatency-2:0], issue};
      if (start_i) begin
        done_q <= 1'b0;
      end else if (flight_q[MulLatency-1]) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (flight_q[MulLatency-1]) begin
      p_q <= p_i;
    end
  end

  assign req_o  = issue ? '{valid: 1'b1, a: a_i, b: b_i} : '0;
  assign done_o = done_q;
  assign p_o    = p_q;

  `HWK_ASSERT(one_at_a_time_a, start_i |-> !pending_q && (flight_q == '0), clk_i, rst_ni)
  `HWK_ASSERT(operands_held_a, pending_q |-> $stable(a_i) && $stable(b_i), clk_i, rst_ni)

endmodule
