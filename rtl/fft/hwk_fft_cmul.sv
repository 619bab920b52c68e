`include "hwk_assert.svh"

module hwk_fft_cmul
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic      clk_i,
    input  fft_cplx_t a_i,
    input  fft_cplx_t w_i,
    output fft_cplx_t p_o,
    output logic      sat_o
);

  localparam int unsigned HalfW = FftDataW / 2;
  localparam int unsigned PartW = FftDataW + HalfW + 1;
  localparam int unsigned ProductW = 2 * FftDataW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned Products = 4;

  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [SumW-1:0] sum_t;

  fft_cplx_t                a_q;
  fft_cplx_t                w_q;
  fft_data_t [Products-1:0] factor;
  fft_data_t [Products-1:0] coeff;
  part_t     [Products-1:0] high_q;
  part_t     [Products-1:0] low_q;
  product_t  [Products-1:0] product_q;
  sum_t                     re_q;
  sum_t                     im_q;
  wide_t                    re_round;
  wide_t                    im_round;
  fft_cplx_t                p_q;
  logic                     sat_q;

  // products ar wr, ai wi, ar wi, ai wr
  assign factor = {a_q.im, a_q.re, a_q.im, a_q.re};
  assign coeff  = {w_q.re, w_q.im, w_q.im, w_q.re};

  // operands, split partial products, products, sums, rounding
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    w_q <= w_i;
    for (int i = 0; i < Products; i++) begin
      high_q[i] <= part_t'(factor[i]) * part_t'($signed(coeff[i][FftDataW-1:HalfW]));
      low_q[i] <= part_t'(factor[i]) * part_t'($signed({1'b0, coeff[i][HalfW-1:0]}));
      product_q[i] <= (product_t'(high_q[i]) <<< HalfW) + product_t'(low_q[i]);
    end
    re_q   <= sum_t'(product_q[0]) - sum_t'(product_q[1]);
    im_q   <= sum_t'(product_q[2]) + sum_t'(product_q[3]);
    p_q.re <= clip16(re_round);
    p_q.im <= clip16(im_round);
    sat_q  <= clips16(re_round) || clips16(im_round);
  end

  assign re_round = (wide_t'(re_q) + wide_t'(1 << (FftDataW - 2))) >>> (FftDataW - 1);
  assign im_round = (wide_t'(im_q) + wide_t'(1 << (FftDataW - 2))) >>> (FftDataW - 1);

  assign p_o = p_q;
  assign sat_o = sat_q;

endmodule
