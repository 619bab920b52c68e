`include "hwk_assert.svh"

module hwk_fft_stage_last
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter  int unsigned Stage   = FftStages,
    localparam int unsigned Delay   = 1,
    localparam int unsigned Latency = Delay + 1
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          in_valid_i,
    input  logic          in_first_i,
    input  word_index_t   in_index_i,
    input  frame_ctl_t    in_ctl_i,
    input  quarter_word_t in_data_i,
    output logic          out_valid_o,
    output logic          out_first_o,
    output word_index_t   out_index_o,
    output frame_ctl_t    out_ctl_o,
    output fft_word_t     out_data_o,
    output logic          out_sat_o
);

  localparam int unsigned Pairs = FftLanes / 2;

  logic                      pair_valid;
  logic                      pair_first;
  word_index_t               pair_index;
  frame_ctl_t                pair_ctl;
  quarter_word_t             pair_data;
  logic          [Pairs-1:0] bfly_sat;
  logic                      unused_pair;

  // one-word commutator swaps b0 into lane bit 0
  hwk_fft_commutator #(
      .LaneW($bits(quarter_cplx_t)),
      .Delay(Delay)
  ) u_commutator (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cross_i(in_valid_i && in_index_i[0]),
      .data_i (in_data_i),
      .data_o (pair_data)
  );

  hwk_fft_frame_delay #(
      .Delay(Delay)
  ) u_pair_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(in_first_i),
      .ctl_i  (in_ctl_i),
      .valid_o(pair_valid),
      .first_o(pair_first),
      .index_o(pair_index),
      .ctl_o  (pair_ctl)
  );

  assign unused_pair = ^{pair_valid, pair_first, pair_index, pair_ctl.id, pair_ctl.inverse};

  for (genvar g = 0; g < Pairs; g++) begin : g_pair
    hwk_fft_bfly #(
        .in_cplx_t(quarter_cplx_t)
    ) u_bfly (
        .clk_i  (clk_i),
        .shift_i(pair_ctl.shift[Stage-1]),
        .a_i    (pair_data[2*g]),
        .b_i    (pair_data[2*g+1]),
        .u_o    (out_data_o[2*g]),
        .v_o    (out_data_o[2*g+1]),
        .sat_o  (bfly_sat[g])
    );
  end

  assign out_sat_o = |bfly_sat;

  hwk_fft_frame_delay #(
      .Delay(Latency)
  ) u_out_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(in_first_i),
      .ctl_i  (in_ctl_i),
      .valid_o(out_valid_o),
      .first_o(out_first_o),
      .index_o(out_index_o),
      .ctl_o  (out_ctl_o)
  );

  `HWK_ASSERT(frame_length_a, in_valid_i && !in_first_i |-> in_index_i != '0, clk_i, rst_ni)

endmodule
