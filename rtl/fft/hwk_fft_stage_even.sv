`include "hwk_assert.svh"

module hwk_fft_stage_even
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter  int unsigned Stage   = 2,
    parameter  int unsigned Delay   = 256,
    localparam int unsigned Latency = Delay + 10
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
    output fft_word_t   out_data_o,
    output logic        out_sat_o
);

  localparam int unsigned Pairs = FftLanes / 2;
  localparam int unsigned Bit = $clog2(Delay);
  localparam int unsigned QuarterW = Bit + 1;
  localparam int unsigned Scale = Stage - 2;
  localparam int unsigned AlignDepth = 3;
  localparam int unsigned ExactDepth = 4;
  localparam int unsigned ModeDepth = ExactDepth + 1;
  localparam int unsigned SatDepth = 9;

  typedef logic [QuarterW-1:0] quarter_t;

  logic                         pair_valid;
  logic                         pair_first;
  logic                         unused_pair;
  word_index_t                  pair_index;
  frame_ctl_t                   pair_ctl;
  fft_word_t                    pair_data;
  fft_word_t                    bfly_data;
  logic        [     Pairs-1:0] bfly_sat;
  fft_word_t   [AlignDepth-1:0] align_q;
  logic        [  SatDepth-1:0] bfly_sat_q;
  logic        [  AlignDepth:0] inverse_q;
  logic        [  FftLanes-1:0] lane_sat;
  fft_word_t                    out_q;
  logic                         sat_q;

  // pairing across lanes 0-1 and 2-3
  hwk_fft_commutator #(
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

  assign unused_pair = ^{pair_first, pair_ctl.id};

  // butterflies
  for (genvar g = 0; g < Pairs; g++) begin : g_pair
    hwk_fft_bfly u_bfly (
        .clk_i  (clk_i),
        .shift_i(pair_ctl.shift[Stage-1]),
        .a_i    (pair_data[2*g]),
        .b_i    (pair_data[2*g+1]),
        .u_o    (bfly_data[2*g]),
        .v_o    (bfly_data[2*g+1]),
        .sat_o  (bfly_sat[g])
    );
  end

  // data waits for the twiddle lookup
  always_ff @(posedge clk_i) begin
    align_q[0] <= bfly_data;
    for (int i = 1; i < AlignDepth; i++) begin
      align_q[i] <= align_q[i-1];
    end
    inverse_q[0] <= pair_ctl.inverse;
    for (int i = 1; i <= AlignDepth; i++) begin
      inverse_q[i] <= inverse_q[i-1];
    end
    bfly_sat_q[0] <= |bfly_sat;
    for (int i = 1; i < SatDepth; i++) begin
      bfly_sat_q[i] <= bfly_sat_q[i-1];
    end
  end

  // Lane bits after the swap are (b1, pair bit), and the block offset n3 is
  // the index bits below the swapped one with b1 inserted above bit 0.
  for (genvar l = 0; l < FftLanes; l++) begin : g_lane
    localparam logic LaneLow = 1'(l % 2);
    localparam logic LaneHigh = 1'(l / 2);

    quarter_t                        offset;
    twiddle_index_t                  exponent;
    fft_cplx_t                       w;
    twiddle_mode_t                   mode;
    fft_cplx_t                       product;
    logic                            product_sat;
    fft_cplx_t                       exact_q;
    logic                            exact_sat_q;
    fft_cplx_t      [ExactDepth-1:0] exact_line_q;
    logic           [ExactDepth-1:0] exact_sat_line_q;
    twiddle_mode_t  [ ModeDepth-1:0] mode_line_q;

    assign offset = {pair_index[Bit-1:1], LaneHigh, pair_index[0]};

    always_comb begin
      exponent = '0;
      if (pair_index[Bit]) begin
        exponent = exponent + twiddle_index_t'(offset);
      end
      if (LaneLow) begin
        exponent = exponent + (twiddle_index_t'(offset) << 1);
      end
      exponent = exponent << Scale;
    end

    hwk_fft_twiddle u_twiddle (
        .clk_i    (clk_i),
        .index_i  (exponent),
        .inverse_i(pair_ctl.inverse),
        .w_o      (w),
        .mode_o   (mode)
    );

    hwk_fft_cmul u_cmul (
        .clk_i(clk_i),
        .a_i  (align_q[AlignDepth-1][l]),
        .w_i  (w),
        .p_o  (product),
        .sat_o(product_sat)
    );

    // e = 0 and e = L/4 bypass the multiplier
    always_ff @(posedge clk_i) begin
      if (mode == TwiddleQuarter) begin
        exact_q     <= rotate(align_q[AlignDepth-1][l], inverse_q[AlignDepth]);
        exact_sat_q <= rotate_clips(align_q[AlignDepth-1][l], inverse_q[AlignDepth]);
      end else begin
        exact_q     <= align_q[AlignDepth-1][l];
        exact_sat_q <= 1'b0;
      end
      exact_line_q[0]     <= exact_q;
      exact_sat_line_q[0] <= exact_sat_q;
      mode_line_q[0]      <= mode;
      for (int i = 1; i < ExactDepth; i++) begin
        exact_line_q[i]     <= exact_line_q[i-1];
        exact_sat_line_q[i] <= exact_sat_line_q[i-1];
      end
      for (int i = 1; i < ModeDepth; i++) begin
        mode_line_q[i] <= mode_line_q[i-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (mode_line_q[ModeDepth-1] == TwiddleGeneral) begin
        out_q[l]    <= product;
        lane_sat[l] <= product_sat;
      end else begin
        out_q[l]    <= exact_line_q[ExactDepth-1];
        lane_sat[l] <= exact_sat_line_q[ExactDepth-1];
      end
    end
  end

  assign sat_q = |lane_sat || bfly_sat_q[SatDepth-1];

  assign out_data_o = out_q;
  assign out_sat_o = sat_q;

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

  `HWK_ASSERT(pair_frame_a,
              pair_valid |-> in_valid_i || pair_index >= word_index_t'(FftWords - Delay), clk_i,
              rst_ni)

endmodule
