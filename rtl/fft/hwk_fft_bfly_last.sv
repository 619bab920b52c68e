`include "hwk_assert.svh"

module hwk_fft_bfly_last
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic          clk_i,
    input  logic          shift_i,
    input  quarter_cplx_t a_i,
    input  quarter_cplx_t b_i,
    output fft_cplx_t     u_o,
    output fft_cplx_t     v_o,
    output logic          sat_o
);

  localparam int unsigned SumW = QuarterDataW + 1;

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

  // both fraction bits go with the stage shift
  assign shift         = 2 + 32'(shift_i);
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
