`include "hwk_assert.svh"

module hwk_fft_c8mul
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter int unsigned Exponent = 1
) (
    input  logic          clk_i,
    input  logic          inverse_i,
    input  quarter_cplx_t a_i,
    output quarter_cplx_t p_o,
    output logic          sat_o
);

  // A sum or difference is at most 2^18 in magnitude and 23170 is below 2^15, so the product
  // fits DiffW + 14 bits, which is the width of wide_t.
  localparam int unsigned DiffW = QuarterDataW + 2;
  localparam int unsigned ProductW = DiffW + 14;

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [ProductW-1:0] product_t;

  diff_t         plus;
  diff_t         minus;
  diff_t         re_diff;
  diff_t         im_diff;
  diff_t         re_q;
  diff_t         im_q;
  product_t      re_high_q;
  product_t      re_mid_q;
  product_t      re_low_q;
  product_t      im_high_q;
  product_t      im_mid_q;
  product_t      im_low_q;
  product_t      re_upper_q;
  product_t      re_lower_q;
  product_t      im_upper_q;
  product_t      im_lower_q;
  product_t      re_product_q;
  product_t      im_product_q;
  wide_t         re_round;
  wide_t         im_round;
  quarter_cplx_t p_q;
  logic          sat_q;

  // 23170 (a.re +- a.im) in either component, picked by exponent and direction
  assign plus  = diff_t'(a_i.re) + diff_t'(a_i.im);
  assign minus = diff_t'(a_i.re) - diff_t'(a_i.im);

  always_comb begin
    if (Exponent == 1) begin
      re_diff = inverse_i ? minus : plus;
      im_diff = inverse_i ? plus : -minus;
    end else begin
      re_diff = inverse_i ? -plus : -minus;
      im_diff = inverse_i ? minus : -plus;
    end
  end

  // 23170 = 2^14 + 2^12 + 2^11 + 2^9 + 2^7 + 2^1
  always_ff @(posedge clk_i) begin
    re_q <= re_diff;
    im_q <= im_diff;
    re_high_q <= (product_t'(re_q) <<< 14) + (product_t'(re_q) <<< 12);
    re_mid_q <= (product_t'(re_q) <<< 11) + (product_t'(re_q) <<< 9);
    re_low_q <= (product_t'(re_q) <<< 7) + (product_t'(re_q) <<< 1);
    im_high_q <= (product_t'(im_q) <<< 14) + (product_t'(im_q) <<< 12);
    im_mid_q <= (product_t'(im_q) <<< 11) + (product_t'(im_q) <<< 9);
    im_low_q <= (product_t'(im_q) <<< 7) + (product_t'(im_q) <<< 1);
    re_upper_q <= re_high_q + re_mid_q;
    re_lower_q <= re_low_q;
    im_upper_q <= im_high_q + im_mid_q;
    im_lower_q <= im_low_q;
    re_product_q <= re_upper_q + re_lower_q;
    im_product_q <= im_upper_q + im_lower_q;
    p_q.re <= clip18(re_round);
    p_q.im <= clip18(im_round);
    sat_q <= clips18(re_round) || clips18(im_round);
  end

  assign re_round = round_even(wide_t'(re_product_q), FftDataW - 1);
  assign im_round = round_even(wide_t'(im_product_q), FftDataW - 1);

  assign p_o = p_q;
  assign sat_o = sat_q;

  if (Exponent != 1 && Exponent != 3) begin : g_bad_exponent
    $error("hwk_fft_c8mul: exponent %0d has no constant", Exponent);
  end

endmodule
