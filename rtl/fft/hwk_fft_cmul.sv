`include "hwk_assert.svh"

module hwk_fft_cmul
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter type in_cplx_t = fft_cplx_t
) (
    input  logic      clk_i,
    input  in_cplx_t  a_i,
    input  fft_cplx_t w_i,
    output fft_cplx_t p_o,
    output logic      sat_o
);

  localparam int unsigned InW = $bits(a_i.re);
  localparam int unsigned FractionW = InW - FftDataW;
  localparam int unsigned HalfW = FftDataW / 2;
  localparam int unsigned FactorW = InW + 1;
  localparam int unsigned CoeffW = FftDataW + 1;
  localparam int unsigned HighW = CoeffW - HalfW;
  localparam int unsigned PartW = FactorW + HighW + 1;
  localparam int unsigned ProductW = WideW;
  localparam int unsigned Products = 3;

  typedef logic signed [FactorW-1:0] factor_t;
  typedef logic signed [CoeffW-1:0] coeff_t;
  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [ProductW-1:0] product_t;

  factor_t   [Products-1:0] factor;
  factor_t   [Products-1:0] factor_q;
  coeff_t    [Products-1:0] coeff;
  coeff_t    [Products-1:0] coeff_q;
  part_t     [Products-1:0] high_q;
  part_t     [Products-1:0] low_q;
  product_t  [Products-1:0] product_q;
  product_t                 re_q;
  product_t                 im_q;
  wide_t                    re_round;
  wide_t                    im_round;
  fft_cplx_t                p_q;
  logic                     sat_q;

  // Three products give the exact sums:
  // re = wr (ar + ai) - ai (wr + wi), im = wr (ar + ai) + ar (wi - wr)
  // The data take the wide side, so the twiddle side splits into two parts.
  assign factor[0] = factor_t'(a_i.re) + factor_t'(a_i.im);
  assign factor[1] = factor_t'(a_i.re);
  assign factor[2] = factor_t'(a_i.im);
  assign coeff[0]  = coeff_t'(w_i.re);
  assign coeff[1]  = coeff_t'(w_i.im) - coeff_t'(w_i.re);
  assign coeff[2]  = coeff_t'(w_i.re) + coeff_t'(w_i.im);

  // Every exact product and sum stays below 2^33 in magnitude, so the partial
  // sums may wrap at the width of wide_t.
  always_ff @(posedge clk_i) begin
    factor_q <= factor;
    coeff_q  <= coeff;
    for (int i = 0; i < Products; i++) begin
      high_q[i] <= part_t'(factor_q[i]) * part_t'($signed(coeff_q[i][CoeffW-1:HalfW]));
      low_q[i] <= part_t'(factor_q[i]) * part_t'($signed({1'b0, coeff_q[i][HalfW-1:0]}));
      product_q[i] <= (product_t'(high_q[i]) <<< HalfW) + product_t'(low_q[i]);
    end
    re_q   <= product_q[0] - product_q[2];
    im_q   <= product_q[0] + product_q[1];
    p_q.re <= clip16(re_round);
    p_q.im <= clip16(im_round);
    sat_q  <= clips16(re_round) || clips16(im_round);
  end

  assign re_round = round_even(re_q, FftDataW - 1 + FractionW);
  assign im_round = round_even(im_q, FftDataW - 1 + FractionW);

  assign p_o = p_q;
  assign sat_o = sat_q;

endmodule
