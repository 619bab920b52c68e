`include "hwk_assert.svh"

module hwk_fft_bfly
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter type in_cplx_t = guard_cplx_t
) (
    input  logic      clk_i,
    input  logic      shift_i,
    input  in_cplx_t  a_i,
    input  in_cplx_t  b_i,
    output fft_cplx_t u_o,
    output fft_cplx_t v_o,
    output logic      sat_o
);

  localparam int unsigned InW = $bits(a_i.re);
  localparam int unsigned SumW = InW + 1;
  localparam int unsigned FractionW = InW - FftDataW;

  typedef logic signed [SumW-1:0] sum_t;

  sum_t        sum_re;
  sum_t        sum_im;
  sum_t        diff_re;
  sum_t        diff_im;
  int unsigned shift;
  wide_t       sum_re_round;
  wide_t       sum_im_round;
  wide_t       diff_re_round;
  wide_t       diff_im_round;
  fft_cplx_t   u_q;
  fft_cplx_t   v_q;
  logic        sat_q;

  assign sum_re        = sum_t'(a_i.re) + sum_t'(b_i.re);
  assign sum_im        = sum_t'(a_i.im) + sum_t'(b_i.im);
  assign diff_re       = sum_t'(a_i.re) - sum_t'(b_i.re);
  assign diff_im       = sum_t'(a_i.im) - sum_t'(b_i.im);

  // the input's fraction bits go with the stage shift
  assign shift         = FractionW + 32'(shift_i);
  assign sum_re_round  = round_even(wide_t'(sum_re), shift);
  assign sum_im_round  = round_even(wide_t'(sum_im), shift);
  assign diff_re_round = round_even(wide_t'(diff_re), shift);
  assign diff_im_round = round_even(wide_t'(diff_im), shift);

  always_ff @(posedge clk_i) begin
    u_q.re <= clip16(sum_re_round);
    u_q.im <= clip16(sum_im_round);
    v_q.re <= clip16(diff_re_round);
    v_q.im <= clip16(diff_im_round);
    sat_q <= clips16(
        sum_re_round
    ) || clips16(
        sum_im_round
    ) || clips16(
        diff_re_round
    ) || clips16(
        diff_im_round
    );
  end

  assign u_o   = u_q;
  assign v_o   = v_q;
  assign sat_o = sat_q;

endmodule
