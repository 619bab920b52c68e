`include "hwk_assert.svh"

module hwk_loop_aid_fold
  import hwk_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            valid_i,
    input  aid_rem_t        rem_i,
    output logic            valid_o,
    output logic     [15:0] frac_o
);

  localparam int unsigned RecipW = 31;
  localparam int unsigned RecipShift = 20;

  // ceil(2^36 / 77), exact for every remainder below 77
  localparam logic signed [RecipW-1:0] Recip = 31'sd892460737;

  logic signed [RecipW+7:0] product;

  hwk_loop_mul #(
      .AW(8),
      .BW(RecipW)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    ($signed({1'b0, rem_i})),
      .b_i    (Recip),
      .valid_o(valid_o),
      .p_o    (product)
  );

  assign frac_o = $unsigned(16'(product >>> RecipShift));

  `HWK_ASSERT(rem_range_a, valid_i |-> (rem_i < aid_rem_t'(AidModulus)), clk_i, rst_ni)

endmodule
