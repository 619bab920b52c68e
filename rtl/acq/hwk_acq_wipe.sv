`include "hwk_assert.svh"

module hwk_acq_wipe
  import hwk_pkg::*;
  import hwk_acq_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    input  fft_meta_t                  in_meta_i,
    input  logic                       in_code_i,
    input  logic        [FftLanes-1:0] in_chips_i,
    input  logic        [FftLanes-1:0] in_zero_i,
    input  phase_frac_t [FftLanes-1:0] in_phase_i,
    input  snap_word_t                 in_samples_i,
    output logic                       out_valid_o,
    output fft_meta_t                  out_meta_o,
    output fft_word_t                  out_data_o
);

  localparam int unsigned LevelW = SampleCodeW + 1;
  localparam int unsigned TableW = 8;
  localparam int unsigned ProductW = LevelW + TableW;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned Latency = 2 + MulLatency + 1;

  typedef logic signed [LevelW-1:0] level_t;
  typedef logic signed [TableW-1:0] table_t;
  typedef logic signed [ProductW-1:0] product_t;

  typedef struct packed {
    logic      valid;
    fft_meta_t meta;
  } side_t;

  side_t [Latency-1:0] side_q;

  level_t [FftLanes-1:0] level_i_q[2];
  level_t [FftLanes-1:0] level_q_q[2];
  logic [FftLanes-1:0][7:0] index_q;
  table_t [FftLanes-1:0] cos_d;
  table_t [FftLanes-1:0] sin_d;
  table_t [FftLanes-1:0] cos_q;
  table_t [FftLanes-1:0] sin_q;
  product_t [FftLanes-1:0][3:0] product;
  fft_word_t data_q;

  function automatic level_t level_of(sample_code_t code);
    return (level_t'(code) <<< 1) + level_t'(1);
  endfunction

  // side band
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else begin
      side_q[0] <= '{valid: in_valid_i, meta: in_meta_i};
      for (int unsigned k = 1; k < Latency; k++) begin
        side_q[k] <= side_q[k-1];
      end
    end
  end

  // levels and table index; a code frame carries its chips at phase zero
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      if (in_code_i) begin
        level_i_q[0][l] <= in_zero_i[l] ? '0 : (in_chips_i[l] ? -level_t'(1) : level_t'(1));
        level_q_q[0][l] <= '0;
        index_q[l] <= '0;
      end else begin
        level_i_q[0][l] <= level_of(in_samples_i[l].i);
        level_q_q[0][l] <= level_of(in_samples_i[l].q);
        index_q[l] <= in_phase_i[l][31:24];
      end
    end
    level_i_q[1] <= level_i_q[0];
    level_q_q[1] <= level_q_q[0];
    cos_q <= cos_d;
    sin_q <= sin_d;
  end

  // carrier table and rotation products: xi c, xq s, xq c, xi s
  for (genvar l = 0; l < FftLanes; l++) begin : g_lane
    hwk_corr_carrier_table u_table (
        .index_i(index_q[l]),
        .cos_o  (cos_d[l]),
        .sin_o  (sin_d[l])
    );

    hwk_corr_mult #(
        .AW(LevelW),
        .BW(TableW)
    ) u_mul_ic (
        .clk_i(clk_i),
        .a_i  (level_i_q[1][l]),
        .b_i  (cos_q[l]),
        .p_o  (product[l][0])
    );

    hwk_corr_mult #(
        .AW(LevelW),
        .BW(TableW)
    ) u_mul_qs (
        .clk_i(clk_i),
        .a_i  (level_q_q[1][l]),
        .b_i  (sin_q[l]),
        .p_o  (product[l][1])
    );

    hwk_corr_mult #(
        .AW(LevelW),
        .BW(TableW)
    ) u_mul_qc (
        .clk_i(clk_i),
        .a_i  (level_q_q[1][l]),
        .b_i  (cos_q[l]),
        .p_o  (product[l][2])
    );

    hwk_corr_mult #(
        .AW(LevelW),
        .BW(TableW)
    ) u_mul_is (
        .clk_i(clk_i),
        .a_i  (level_i_q[1][l]),
        .b_i  (sin_q[l]),
        .p_o  (product[l][3])
    );
  end

  // rotated sample
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      data_q[l].re <= fft_data_t'(product[l][0]) + fft_data_t'(product[l][1]);
      data_q[l].im <= fft_data_t'(product[l][2]) - fft_data_t'(product[l][3]);
    end
  end

  assign out_valid_o = side_q[Latency-1].valid;
  assign out_meta_o  = side_q[Latency-1].meta;
  assign out_data_o  = data_q;

  `HWK_ASSERT_KNOWN(valid_known_a, out_valid_o, clk_i, rst_ni)

endmodule
