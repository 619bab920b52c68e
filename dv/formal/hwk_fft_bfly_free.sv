// Stand in for the FFT arithmetic in proofs of the frame bookkeeping. Every result comes from an
// undriven wire, which the proof script makes free on every cycle before prep. Left to prep, the
// wire would become a constant x, and each reader of it could resolve that x differently.
module hwk_fft_bfly_keep
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic        clk_i,
    input  logic        shift_i,
    input  fft_cplx_t   a_i,
    input  fft_cplx_t   b_i,
    output guard_cplx_t u_o,
    output guard_cplx_t v_o,
    output logic        sat_o
);

  guard_cplx_t free_u;
  guard_cplx_t free_v;
  logic        free_sat;
  logic        unused;

  assign u_o    = free_u;
  assign v_o    = free_v;
  assign sat_o  = free_sat;
  assign unused = ^{clk_i, shift_i, a_i, b_i};

endmodule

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

  quarter_cplx_t free_u;
  quarter_cplx_t free_v;
  logic          free_sat;
  logic          unused;

  assign u_o    = free_u;
  assign v_o    = free_v;
  assign sat_o  = free_sat;
  assign unused = ^{clk_i, shift_i, a_i, b_i};

endmodule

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

  fft_cplx_t free_u;
  fft_cplx_t free_v;
  logic      free_sat;
  logic      unused;

  assign u_o    = free_u;
  assign v_o    = free_v;
  assign sat_o  = free_sat;
  assign unused = ^{clk_i, shift_i, a_i, b_i};

endmodule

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

  quarter_cplx_t free_p;
  logic          free_sat;
  logic          unused;

  assign p_o    = free_p;
  assign sat_o  = free_sat;
  assign unused = ^{clk_i, inverse_i, a_i};

endmodule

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

  fft_cplx_t free_p;
  logic      free_sat;
  logic      unused;

  assign p_o    = free_p;
  assign sat_o  = free_sat;
  assign unused = ^{clk_i, a_i, w_i};

endmodule

module hwk_fft_commutator
  import hwk_pkg::*;
#(
    parameter int unsigned LaneW = $bits(fft_cplx_t),
    parameter int unsigned Delay = 1,
    parameter bit          Ram   = (FftLanes * LaneW * Delay >= 4096)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cross_i,
    input  logic [FftLanes-1:0][LaneW-1:0] data_i,
    output logic [FftLanes-1:0][LaneW-1:0] data_o
);

  logic [FftLanes-1:0][LaneW-1:0] free_data;
  logic                           unused;

  assign data_o = free_data;
  assign unused = ^{clk_i, rst_ni, cross_i, data_i};

endmodule
