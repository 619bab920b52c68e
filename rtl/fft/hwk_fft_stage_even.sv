`include "hwk_assert.svh"

module hwk_fft_stage_even
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter int unsigned Stage = 2,
    parameter int unsigned Delay = 256
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  logic        in_first_i,
    input  word_index_t in_index_i,
    input  frame_ctl_t  in_ctl_i,
    input  guard_word_t in_data_i,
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
  localparam int unsigned LookupDepth = 4;
  localparam int unsigned ExactDepth = 4;
  localparam int unsigned ModeDepth = ExactDepth + 1;
  localparam int unsigned SatDepth = 9;
  localparam int unsigned ProductLatency = 10;
  localparam int unsigned Units = 3;
  localparam int unsigned SharedUnit = 0;
  localparam int unsigned FractionRamDelay = 128;

  typedef logic [QuarterW-1:0] quarter_t;
  typedef fft_cplx_t [Pairs-1:0] pair_word_t;
  typedef quarter_cplx_t [Pairs-1:0] pair_quarter_t;
  typedef guard_cplx_t [Pairs-1:0] pair_guard_t;
  typedef logic [1:0] fraction_t;

  // multiplier of each lane, lanes 0 and 2 share unit 0
  function automatic int unsigned lane_unit(int unsigned lane);
    return (lane % 2 == 0) ? SharedUnit : 1 + lane / 2;
  endfunction

  function automatic twiddle_index_t lane_exponent(word_index_t index, logic high, logic low);
    quarter_t       offset;
    twiddle_index_t exponent;
    offset   = {index[Bit-1:1], high, index[0]};
    exponent = '0;
    if (index[Bit]) begin
      exponent = exponent + twiddle_index_t'(offset);
    end
    if (low) begin
      exponent = exponent + (twiddle_index_t'(offset) << 1);
    end
    return exponent << Scale;
  endfunction

  logic                                             pair_valid;
  logic                                             pair_first;
  word_index_t                                      pair_index;
  frame_ctl_t                                       pair_ctl;
  fft_word_t                                        in_whole;
  fraction_t      [   FftLanes-1:0]                 in_fraction;
  fft_word_t                                        pair_whole;
  fraction_t      [   FftLanes-1:0]                 pair_fraction;
  logic                                             late_valid;
  logic                                             late_first;
  word_index_t                                      late_index;
  frame_ctl_t                                       late_ctl;
  fft_word_t                                        line_in;
  fft_word_t                                        line_out;
  fraction_t      [      Pairs-1:0]                 fraction_in;
  fraction_t      [      Pairs-1:0]                 fraction_out;
  logic                                             early_valid;
  logic                                             early_first;
  word_index_t                                      early_index;
  frame_ctl_t                                       early_ctl;
  logic                                             unused_frame;

  // per path: 0 is lanes 0-1 on time, 1 is lanes 2-3 a delay later
  word_index_t    [      Pairs-1:0]                 path_index;
  frame_ctl_t     [      Pairs-1:0]                 path_ctl;
  pair_guard_t    [      Pairs-1:0]                 path_data;
  pair_quarter_t  [      Pairs-1:0]                 bfly_data;
  logic           [      Pairs-1:0]                 bfly_sat;
  pair_quarter_t  [      Pairs-1:0][AlignDepth-1:0] align_q;
  logic           [      Pairs-1:0][  AlignDepth:0] inverse_q;
  logic           [      Pairs-1:0][  SatDepth-1:0] bfly_sat_q;

  // twiddle lookups and multipliers
  logic                                             share_early;
  logic           [LookupDepth-1:0]                 share_q;
  twiddle_index_t [   FftLanes-1:0]                 exponent;
  twiddle_index_t [      Units-1:0]                 unit_exponent;
  logic           [      Units-1:0]                 unit_inverse;
  fft_cplx_t      [      Units-1:0]                 unit_w;
  twiddle_mode_t  [      Units-1:0]                 unit_mode;
  quarter_cplx_t  [      Units-1:0]                 unit_a;
  fft_cplx_t      [      Units-1:0]                 unit_product;
  logic           [      Units-1:0]                 unit_sat;
  quarter_cplx_t  [   FftLanes-1:0]                 lane_a;
  twiddle_mode_t  [   FftLanes-1:0]                 lane_mode;
  fft_word_t                                        lane_q;
  logic           [   FftLanes-1:0]                 lane_sat;

  // saturation of the early lanes by frame
  logic           [   FrameIds-1:0]                 early_sat_q;
  logic                                             early_sat;
  logic                                             late_sat;
  logic                                             out_last;

  // Pairing across lanes 0-1 and 2-3. The fraction bits take their own line,
  // so that the whole parts keep the 128-bit macros.
  for (genvar l = 0; l < FftLanes; l++) begin : g_split
    assign in_whole[l].re = in_data_i[l].re[GuardW-1:1];
    assign in_whole[l].im = in_data_i[l].im[GuardW-1:1];
    assign in_fraction[l] = {in_data_i[l].re[0], in_data_i[l].im[0]};
  end

  hwk_fft_commutator #(
      .LaneW($bits(fft_cplx_t)),
      .Delay(Delay)
  ) u_commutator (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cross_i(in_valid_i && in_index_i[Bit]),
      .data_i (in_whole),
      .data_o (pair_whole)
  );

  hwk_fft_commutator #(
      .LaneW($bits(fraction_t)),
      .Delay(Delay),
      .Ram  (Delay >= FractionRamDelay)
  ) u_fraction_commutator (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cross_i(in_valid_i && in_index_i[Bit]),
      .data_i (in_fraction),
      .data_o (pair_fraction)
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

  // Lanes 2 and 3 run one delay behind lanes 0 and 1. Lanes 0 and 2 need a
  // general twiddle only while their pairing bit is set, which now falls in
  // alternate runs of words, so they share one lookup and one multiplier.
  // The same line then holds back lanes 0 and 1 to realign the word.
  assign line_in[0]  = pair_whole[2];
  assign line_in[1]  = pair_whole[3];
  assign line_in[2]  = lane_q[0];
  assign line_in[3]  = lane_q[1];
  assign fraction_in = {pair_fraction[3], pair_fraction[2]};

  hwk_fft_delay #(
      .Width($bits(fft_word_t)),
      .Delay(Delay)
  ) u_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(line_in),
      .data_o(line_out)
  );

  hwk_fft_delay #(
      .Width($bits(fraction_in)),
      .Delay(Delay),
      .Ram  (Delay >= FractionRamDelay)
  ) u_fraction_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(fraction_in),
      .data_o(fraction_out)
  );

  hwk_fft_frame_delay #(
      .Delay(Delay)
  ) u_late_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(pair_first),
      .ctl_i  (pair_ctl),
      .valid_o(late_valid),
      .first_o(late_first),
      .index_o(late_index),
      .ctl_o  (late_ctl)
  );

  assign path_index[0] = pair_index;
  assign path_ctl[0]   = pair_ctl;
  assign path_index[1] = late_index;
  assign path_ctl[1]   = late_ctl;
  for (genvar g = 0; g < Pairs; g++) begin : g_join
    assign path_data[0][g].re = {pair_whole[g].re, pair_fraction[g][1]};
    assign path_data[0][g].im = {pair_whole[g].im, pair_fraction[g][0]};
    assign path_data[1][g].re = {line_out[g].re, fraction_out[g][1]};
    assign path_data[1][g].im = {line_out[g].im, fraction_out[g][0]};
  end

  // Butterflies keep two fraction bits, so that an element with a general
  // twiddle is rounded once, by its multiplier.
  for (genvar p = 0; p < Pairs; p++) begin : g_path
    hwk_fft_bfly_quarter u_bfly (
        .clk_i  (clk_i),
        .shift_i(path_ctl[p].shift[Stage-1]),
        .a_i    (path_data[p][0]),
        .b_i    (path_data[p][1]),
        .u_o    (bfly_data[p][0]),
        .v_o    (bfly_data[p][1]),
        .sat_o  (bfly_sat[p])
    );

    always_ff @(posedge clk_i) begin
      align_q[p][0] <= bfly_data[p];
      for (int i = 1; i < AlignDepth; i++) begin
        align_q[p][i] <= align_q[p][i-1];
      end
      inverse_q[p][0] <= path_ctl[p].inverse;
      for (int i = 1; i <= AlignDepth; i++) begin
        inverse_q[p][i] <= inverse_q[p][i-1];
      end
      bfly_sat_q[p][0] <= bfly_sat[p];
      for (int i = 1; i < SatDepth; i++) begin
        bfly_sat_q[p][i] <= bfly_sat_q[p][i-1];
      end
    end
  end

  // Lane bits after the swap are (b1, pair bit), and the block offset n3 is
  // the index bits below the swapped one with b1 inserted above bit 0.
  for (genvar l = 0; l < FftLanes; l++) begin : g_exponent
    assign exponent[l] = lane_exponent(path_index[l/2], 1'(l / 2), 1'(l % 2));
    assign lane_a[l]   = align_q[l/2][AlignDepth-1][l%2];
  end

  // the early lane 0 takes the shared unit while its pairing bit is set
  assign share_early = pair_valid && pair_index[Bit];

  always_ff @(posedge clk_i) begin
    share_q[0] <= share_early;
    for (int i = 1; i < LookupDepth; i++) begin
      share_q[i] <= share_q[i-1];
    end
  end

  assign unit_exponent[SharedUnit] = share_early ? exponent[0] : exponent[2];
  assign unit_inverse[SharedUnit]  = share_early ? pair_ctl.inverse : late_ctl.inverse;
  assign unit_a[SharedUnit]        = share_q[LookupDepth-1] ? lane_a[0] : lane_a[2];
  assign unit_exponent[1]          = exponent[1];
  assign unit_inverse[1]           = pair_ctl.inverse;
  assign unit_a[1]                 = lane_a[1];
  assign unit_exponent[2]          = exponent[3];
  assign unit_inverse[2]           = late_ctl.inverse;
  assign unit_a[2]                 = lane_a[3];

  for (genvar u = 0; u < Units; u++) begin : g_unit
    hwk_fft_twiddle u_twiddle (
        .clk_i    (clk_i),
        .index_i  (unit_exponent[u]),
        .inverse_i(unit_inverse[u]),
        .w_o      (unit_w[u]),
        .mode_o   (unit_mode[u])
    );

    hwk_fft_cmul #(
        .in_cplx_t(quarter_cplx_t)
    ) u_cmul (
        .clk_i(clk_i),
        .a_i  (unit_a[u]),
        .w_i  (unit_w[u]),
        .p_o  (unit_product[u]),
        .sat_o(unit_sat[u])
    );
  end

  // the lane that does not hold the shared unit has e = 0
  assign lane_mode[0] = share_q[LookupDepth-1] ? unit_mode[SharedUnit] : TwiddleOne;
  assign lane_mode[1] = unit_mode[1];
  assign lane_mode[2] = share_q[LookupDepth-1] ? TwiddleOne : unit_mode[SharedUnit];
  assign lane_mode[3] = unit_mode[2];

  // e = 0 and e = L/4 bypass the multiplier, rounded first and rotated a cycle later
  for (genvar l = 0; l < FftLanes; l++) begin : g_lane
    localparam int unsigned Path = l / 2;
    localparam int unsigned Unit = lane_unit(l);

    wide_t                          whole_re;
    wide_t                          whole_im;
    fft_cplx_t                      whole_q;
    logic                           whole_sat_q;
    logic                           whole_inverse_q;
    fft_cplx_t                      exact_q;
    logic                           exact_sat_q;
    fft_cplx_t     [ExactDepth-2:0] exact_line_q;
    logic          [ExactDepth-2:0] exact_sat_line_q;
    twiddle_mode_t [ ModeDepth-1:0] mode_line_q;

    assign whole_re = round_even(wide_t'(lane_a[l].re), QuarterDataW - FftDataW);
    assign whole_im = round_even(wide_t'(lane_a[l].im), QuarterDataW - FftDataW);

    always_ff @(posedge clk_i) begin
      whole_q.re      <= clip16(whole_re);
      whole_q.im      <= clip16(whole_im);
      whole_sat_q     <= clips16(whole_re) || clips16(whole_im);
      whole_inverse_q <= inverse_q[Path][AlignDepth];
      if (mode_line_q[0] == TwiddleQuarter) begin
        exact_q     <= rotate(whole_q, whole_inverse_q);
        exact_sat_q <= whole_sat_q || rotate_clips(whole_q, whole_inverse_q);
      end else begin
        exact_q     <= whole_q;
        exact_sat_q <= whole_sat_q;
      end
      exact_line_q[0]     <= exact_q;
      exact_sat_line_q[0] <= exact_sat_q;
      mode_line_q[0]      <= lane_mode[l];
      for (int i = 1; i < ExactDepth - 1; i++) begin
        exact_line_q[i]     <= exact_line_q[i-1];
        exact_sat_line_q[i] <= exact_sat_line_q[i-1];
      end
      for (int i = 1; i < ModeDepth; i++) begin
        mode_line_q[i] <= mode_line_q[i-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (mode_line_q[ModeDepth-1] == TwiddleGeneral) begin
        lane_q[l]   <= unit_product[Unit];
        lane_sat[l] <= unit_sat[Unit];
      end else begin
        lane_q[l]   <= exact_line_q[ExactDepth-2];
        lane_sat[l] <= exact_sat_line_q[ExactDepth-2];
      end
    end
  end

  assign out_data_o = {lane_q[3], lane_q[2], line_out[3], line_out[2]};

  // early lanes leave the multipliers a delay before the word does
  hwk_fft_frame_delay #(
      .Delay(ProductLatency)
  ) u_early_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(pair_first),
      .ctl_i  (pair_ctl),
      .valid_o(early_valid),
      .first_o(early_first),
      .index_o(early_index),
      .ctl_o  (early_ctl)
  );

  hwk_fft_frame_delay #(
      .Delay(ProductLatency)
  ) u_out_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(late_first),
      .ctl_i  (late_ctl),
      .valid_o(out_valid_o),
      .first_o(out_first_o),
      .index_o(out_index_o),
      .ctl_o  (out_ctl_o)
  );

  assign unused_frame = ^{early_index, early_ctl.inverse, early_ctl.shift};

  // Clipping in the early lanes is kept by frame id and reported with the
  // frame's last output word, by which time every early word has passed.
  assign early_sat = |lane_sat[1:0] || bfly_sat_q[0][SatDepth-1];
  assign late_sat = |lane_sat[3:2] || bfly_sat_q[1][SatDepth-1];
  assign out_last = out_valid_o && (out_index_o == word_index_t'(FftWords - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_sat_q <= '0;
    end else if (early_valid) begin
      if (early_first) begin
        early_sat_q[early_ctl.id] <= early_sat;
      end else if (early_sat) begin
        early_sat_q[early_ctl.id] <= 1'b1;
      end
    end
  end

  assign out_sat_o = late_sat || (out_last && early_sat_q[out_ctl_o.id]);

  `HWK_ASSERT(pair_frame_a,
              pair_valid |-> in_valid_i || pair_index >= word_index_t'(FftWords - Delay), clk_i,
              rst_ni)
  `HWK_ASSERT(share_free_a, share_early |-> !(late_valid && late_index[Bit]), clk_i, rst_ni)
  `HWK_ASSERT(late_follows_a,
              late_valid |-> pair_valid || late_index >= word_index_t'(FftWords - Delay), clk_i,
              rst_ni)

endmodule
