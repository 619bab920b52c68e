`include "hwk_assert.svh"

module hwk_fft_bfly_quarter
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic          clk_i,
    input  logic          shift_i,
    input  guard_cplx_t   a_i,
    input  guard_cplx_t   b_i,
    output quarter_cplx_t u_o,
    output quarter_cplx_t v_o,
    output logic          sat_o
);

  localparam int unsigned SumW = GuardW + 1;

  typedef logic signed [SumW-1:0] sum_t;

  sum_t          sum_re;
  sum_t          sum_im;
  sum_t          diff_re;
  sum_t          diff_im;
  wide_t         sum_re_quarter;
  wide_t         sum_im_quarter;
  wide_t         diff_re_quarter;
  wide_t         diff_im_quarter;
  quarter_cplx_t u_q;
  quarter_cplx_t v_q;
  logic          sat_q;

  assign sum_re = sum_t'(a_i.re) + sum_t'(b_i.re);
  assign sum_im = sum_t'(a_i.im) + sum_t'(b_i.im);
  assign diff_re = sum_t'(a_i.re) - sum_t'(b_i.re);
  assign diff_im = sum_t'(a_i.im) - sum_t'(b_i.im);

  // in quarter units the sum of two half units drops no bit
  assign sum_re_quarter = shift_i ? wide_t'(sum_re) : wide_t'(sum_re) <<< 1;
  assign sum_im_quarter = shift_i ? wide_t'(sum_im) : wide_t'(sum_im) <<< 1;
  assign diff_re_quarter = shift_i ? wide_t'(diff_re) : wide_t'(diff_re) <<< 1;
  assign diff_im_quarter = shift_i ? wide_t'(diff_im) : wide_t'(diff_im) <<< 1;

  always_ff @(posedge clk_i) begin
    u_q.re <= clip18(sum_re_quarter);
    u_q.im <= clip18(sum_im_quarter);
    v_q.re <= clip18(diff_re_quarter);
    v_q.im <= clip18(diff_im_quarter);
    sat_q <= clips18(
        sum_re_quarter
    ) || clips18(
        sum_im_quarter
    ) || clips18(
        diff_re_quarter
    ) || clips18(
        diff_im_quarter
    );
  end

  assign u_o   = u_q;
  assign v_o   = v_q;
  assign sat_o = sat_q;

endmodule
