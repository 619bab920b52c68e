`include "hwk_assert.svh"

module hwk_fft_stage_odd
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter  int unsigned Stage   = 1,
    parameter  int unsigned Delay   = 0,
    localparam int unsigned Latency = Delay + 2
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  logic        in_first_i,
    input  word_index_t in_index_i,
    input  frame_ctl_t  in_ctl_i,
    input  fft_word_t   in_data_i,
    output logic        out_valid_o,
    output logic        out_first_o,
    output word_index_t out_index_o,
    output frame_ctl_t  out_ctl_o,
    output guard_word_t out_data_o,
    output logic        out_sat_o
);

  localparam int unsigned Pairs = FftLanes / 2;

  logic                    pair_valid;
  logic                    pair_first;
  word_index_t             pair_index;
  frame_ctl_t              pair_ctl;
  fft_word_t               pair_data;
  guard_word_t             bfly_data;
  logic        [Pairs-1:0] bfly_sat;
  logic        [Pairs-1:0] rotate_q;
  logic                    inverse_q;
  guard_word_t             out_q;
  logic                    sat_q;
  logic                    unused_pair;

  // pairing across lanes 0-1 and 2-3
  if (Delay > 0) begin : g_commutator
    localparam int unsigned Bit = $clog2(Delay);

    hwk_fft_commutator #(
        .LaneW($bits(fft_cplx_t)),
        .Delay(Delay)
    ) u_commutator (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .cross_i(in_valid_i && in_index_i[Bit]),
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
  end else begin : g_direct
    assign pair_valid = in_valid_i;
    assign pair_first = in_first_i;
    assign pair_data  = in_data_i;
    assign pair_index = in_index_i;
    assign pair_ctl   = in_ctl_i;
  end

  assign unused_pair = ^{pair_valid, pair_first, pair_index, pair_ctl.id, pair_ctl.inverse};

  // butterflies keep the fraction bit for the second stage of the pair
  for (genvar g = 0; g < Pairs; g++) begin : g_pair
    hwk_fft_bfly_keep u_bfly (
        .clk_i  (clk_i),
        .shift_i(pair_ctl.shift[Stage-1]),
        .a_i    (pair_data[2*g]),
        .b_i    (pair_data[2*g+1]),
        .u_o    (bfly_data[2*g]),
        .v_o    (bfly_data[2*g+1]),
        .sat_o  (bfly_sat[g])
    );
  end

  // -j on the difference lanes of the n1 = n2 = 1 quarter
  always_ff @(posedge clk_i) begin
    inverse_q <= pair_ctl.inverse;
    for (int g = 0; g < Pairs; g++) begin
      if (Stage == FftStages - 2) begin
        rotate_q[g] <= (g == 1);
      end else begin
        rotate_q[g] <= pair_index[FftStages-2-Stage];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sat_q <= |bfly_sat;
    for (int g = 0; g < Pairs; g++) begin
      out_q[2*g]   <= bfly_data[2*g];
      out_q[2*g+1] <= rotate_q[g] ? rotate_guard(bfly_data[2*g+1], inverse_q) : bfly_data[2*g+1];
      if (rotate_q[g] && rotate_guard_clips(bfly_data[2*g+1], inverse_q)) begin
        sat_q <= 1'b1;
      end
    end
  end

  assign out_data_o = out_q;
  assign out_sat_o  = sat_q;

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

  if (Stage % 2 != 1 || Stage >= FftStages - 1) begin : g_bad_stage
    $error("hwk_fft_stage_odd: stage %0d does not open a pair", Stage);
  end

  `HWK_ASSERT(frame_length_a, in_valid_i && !in_first_i |-> in_index_i != '0, clk_i, rst_ni)

endmodule
