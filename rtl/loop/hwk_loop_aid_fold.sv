`include "hwk_assert.svh"

module hwk_loop_aid_fold
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
#(
    parameter issue_mask_t Slots = '1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  aid_rem_t           rem_i,
    input  issue_slot_t        slot_i,
    output mul_req_t           mul_o,
    input  mul_p_t             mul_i,
    output logic               valid_o,
    output logic        [15:0] frac_o
);

  localparam int unsigned RecipW = 31;
  localparam int unsigned RecipShift = 20;

  // ceil(2^36 / 77), exact for every remainder below 77
  localparam logic signed [RecipW-1:0] Recip = 31'sd892460737;

  mul_p_t product;

  hwk_loop_mul_port #(
      .Slots(Slots)
  ) u_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .slot_i (slot_i),
      .a_i    (mul_a_t'(Recip)),
      .b_i    (mul_b_t'($signed({1'b0, rem_i}))),
      .req_o  (mul_o),
      .p_i    (mul_i),
      .done_o (valid_o),
      .p_o    (product)
  );

  assign frac_o = $unsigned(16'(product >>> RecipShift));

  `HWK_ASSERT(rem_range_a, start_i |-> (rem_i < aid_rem_t'(AidModulus)), clk_i, rst_ni)

endmodule
