`include "hwk_assert.svh"

module hwk_loop_filter
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  coef_set_t          coef_i,
    input  int_len_t           length_i,
    input  disc_t              phase_err_i,
    input  disc_t              code_err_i,
    input  disc_t              freq_err_i,
    input  accel_t             accel_i,
    input  wide_t              freq_i,
    input  wide_t              code_i,
    input  carr_rate_t         if_rate_i,
    output logic               valid_o,
    output accel_t             accel_o,
    output wide_t              freq_o,
    output wide_t              code_o,
    output carr_rate_t         carr_rate_o,
    output logic signed [31:0] code_part_o,
    output logic signed [33:0] doppler_o
);

  localparam int unsigned LengthW = 6;
  localparam int unsigned ProductW = GainW + ErrScaledW;
  localparam int unsigned TermW = ProductW + 32'd16;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned Latency = 21;

  typedef logic signed [ErrScaledW-1:0] scaled_err_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [LengthW-1:0] length_t;
  typedef logic signed [31:0] word_t;

  typedef struct packed {
    disc_t     phase;
    disc_t     code;
    disc_t     freq;
    coef_set_t coef;
  } error_set_t;

  function automatic term_t shift_term(product_t value, logic [ShiftW-1:0] shift);
    return (term_t'(value) <<< 16) >>> shift;
  endfunction

  function automatic accel_t sat_accel(logic signed [TermW:0] value);
    if (value > (TermW + 1)'(signed'(32'sh7FFF_FFFF))) begin
      return accel_t'(32'sh7FFF_FFFF);
    end else if (value < (TermW + 1)'(signed'(-32'sh8000_0000))) begin
      return accel_t'(-32'sh8000_0000);
    end
    return accel_t'(value);
  endfunction

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // inputs
  coef_set_t coef_q;
  length_t length_q;
  disc_t phase_q;
  disc_t code_q;
  disc_t freq_err_q;
  accel_t accel_q;
  wide_t freq_q;
  wide_t code_state_q;
  carr_rate_t if_rate_q;

  always_ff @(posedge clk_i) begin
    coef_q <= coef_i;
    length_q <= $signed(LengthW'(length_i));
    phase_q <= phase_err_i;
    code_q <= code_err_i;
    freq_err_q <= freq_err_i;
    accel_q <= accel_i;
    freq_q <= freq_i;
    code_state_q <= code_i;
    if_rate_q <= if_rate_i;
  end

  // errors times the dump length
  logic signed [DiscW+LengthW-1:0] phase_long;
  logic signed [DiscW+LengthW-1:0] code_long;
  logic [1:0] long_valid;

  hwk_loop_mul #(
      .AW(DiscW),
      .BW(LengthW)
  ) u_mul_phase_long (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[0]),
      .a_i    (phase_q),
      .b_i    (length_q),
      .valid_o(long_valid[0]),
      .p_o    (phase_long)
  );

  hwk_loop_mul #(
      .AW(DiscW),
      .BW(LengthW)
  ) u_mul_code_long (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[0]),
      .a_i    (code_q),
      .b_i    (length_q),
      .valid_o(long_valid[1]),
      .p_o    (code_long)
  );

  error_set_t errors_d0;
  error_set_t errors_d3;
  disc_t phase_d3;
  disc_t code_d3;
  disc_t freq_err_d3;
  coef_set_t coef_d3;

  assign errors_d0 = '{phase: phase_q, code: code_q, freq: freq_err_q, coef: coef_q};
  assign phase_d3 = errors_d3.phase;
  assign code_d3 = errors_d3.code;
  assign freq_err_d3 = errors_d3.freq;
  assign coef_d3 = errors_d3.coef;

  hwk_loop_delay #(
      .data_t(error_set_t),
      .Stages(MulLatency)
  ) u_delay_errors (
      .clk_i (clk_i),
      .data_i(errors_d0),
      .data_o(errors_d3)
  );

  // gains
  product_t product[NumGains];
  logic [NumGains-1:0] gain_valid;
  scaled_err_t gain_input[NumGains];

  always_comb begin
    gain_input[GainC1] = scaled_err_t'(phase_d3);
    gain_input[GainC2] = scaled_err_t'(phase_long);
    gain_input[GainC3] = scaled_err_t'(phase_long);
    gain_input[GainF2] = scaled_err_t'(freq_err_d3);
    gain_input[GainF3] = scaled_err_t'(freq_err_d3);
    gain_input[GainD1] = scaled_err_t'(code_d3);
    gain_input[GainD2] = scaled_err_t'(code_long);
  end

  for (genvar g = 0; g < NumGains; g++) begin : g_gain
    hwk_loop_mul #(
        .AW(GainW),
        .BW(ErrScaledW)
    ) u_mul_gain (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[MulLatency]),
        .a_i    (coef_d3[g].value),
        .b_i    (gain_input[g]),
        .valid_o(gain_valid[g]),
        .p_o    (product[g])
    );
  end

  coef_set_t coef_d6;

  hwk_loop_delay #(
      .data_t(coef_set_t),
      .Stages(MulLatency)
  ) u_delay_coef (
      .clk_i (clk_i),
      .data_i(coef_d3),
      .data_o(coef_d6)
  );

  // terms
  term_t term_q[NumGains];

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < NumGains; g++) begin
      term_q[g] <= shift_term(product[g], coef_d6[g].shift);
    end
  end

  // acceleration integrator
  accel_t accel_d7;
  accel_t c3_sat_q;
  accel_t f3_sat_q;
  accel_t accel_d8_q;
  logic signed [AccelW:0] accel_sum1_q;
  accel_t f3_sat_d9_q;
  logic signed [AccelW+1:0] accel_sum2_q;
  accel_t accel_new_q;

  hwk_loop_delay #(
      .data_t(accel_t),
      .Stages(2 * MulLatency + 1)
  ) u_delay_accel (
      .clk_i (clk_i),
      .data_i(accel_q),
      .data_o(accel_d7)
  );

  always_ff @(posedge clk_i) begin
    c3_sat_q <= sat_accel((TermW + 1)'(term_q[GainC3]));
    f3_sat_q <= sat_accel((TermW + 1)'(term_q[GainF3]));
    accel_d8_q <= accel_d7;

    accel_sum1_q <= (AccelW + 1)'(accel_d8_q) + (AccelW + 1)'(c3_sat_q);
    f3_sat_d9_q <= f3_sat_q;

    accel_sum2_q <= (AccelW + 2)'(accel_sum1_q) + (AccelW + 2)'(f3_sat_d9_q);

    accel_new_q <= sat_accel((TermW + 1)'(accel_sum2_q));
  end

  // frequency integrator inputs
  wide_t freq_d7;
  wide_t freq_terms;
  wide_t freq_partial;

  hwk_loop_delay #(
      .data_t(wide_t),
      .Stages(2 * MulLatency + 3)
  ) u_delay_freq (
      .clk_i (clk_i),
      .data_i(freq_q),
      .data_o(freq_d7)
  );

  hwk_loop_add48 u_add_freq_terms (
      .clk_i(clk_i),
      .a_i  (wide_t'(term_q[GainC2])),
      .b_i  (wide_t'(term_q[GainF2])),
      .sum_o(freq_terms)
  );

  hwk_loop_add48 u_add_freq_partial (
      .clk_i(clk_i),
      .a_i  (freq_d7),
      .b_i  (freq_terms),
      .sum_o(freq_partial)
  );

  // acceleration times the dump length
  logic signed [AccelW+LengthW-1:0] accel_long;
  length_t length_d11;
  logic accel_long_valid;

  hwk_loop_delay #(
      .data_t(length_t),
      .Stages(11)
  ) u_delay_length (
      .clk_i (clk_i),
      .data_i(length_q),
      .data_o(length_d11)
  );

  hwk_loop_mul #(
      .AW(AccelW),
      .BW(LengthW)
  ) u_mul_accel_long (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[11]),
      .a_i    (accel_new_q),
      .b_i    (length_d11),
      .valid_o(accel_long_valid),
      .p_o    (accel_long)
  );

  // new frequency integrator and the rate
  wide_t freq_partial_d14;
  wide_t freq_new;
  wide_t c1_d16;
  wide_t rate_wide;

  hwk_loop_delay #(
      .data_t(wide_t),
      .Stages(3)
  ) u_delay_freq_partial (
      .clk_i (clk_i),
      .data_i(freq_partial),
      .data_o(freq_partial_d14)
  );

  hwk_loop_add48 u_add_freq_new (
      .clk_i(clk_i),
      .a_i  (freq_partial_d14),
      .b_i  (wide_t'(accel_long)),
      .sum_o(freq_new)
  );

  hwk_loop_delay #(
      .data_t(wide_t),
      .Stages(9)
  ) u_delay_c1 (
      .clk_i (clk_i),
      .data_i(wide_t'(term_q[GainC1])),
      .data_o(c1_d16)
  );

  hwk_loop_add48 u_add_rate (
      .clk_i(clk_i),
      .a_i  (freq_new),
      .b_i  (c1_d16),
      .sum_o(rate_wide)
  );

  // rate with the if, and the doppler it stands for
  carr_rate_t if_d18;
  carr_rate_t carr_rate_q;
  carr_rate_t if_d19_q;
  logic signed [33:0] doppler_q;

  hwk_loop_delay #(
      .data_t(word_t),
      .Stages(18)
  ) u_delay_if (
      .clk_i (clk_i),
      .data_i(if_rate_q),
      .data_o(if_d18)
  );

  always_ff @(posedge clk_i) begin
    carr_rate_q <= carr_rate_t'(rate_wide >>> 16) + if_d18;
    if_d19_q <= if_d18;
    doppler_q <= 34'(carr_rate_q) - 34'(if_d19_q);
  end

  // code integrator and code part
  wide_t code_d7;
  wide_t code_new;
  wide_t d1_d9;
  wide_t code_sum;

  hwk_loop_delay #(
      .data_t(wide_t),
      .Stages(2 * MulLatency + 1)
  ) u_delay_code (
      .clk_i (clk_i),
      .data_i(code_state_q),
      .data_o(code_d7)
  );

  hwk_loop_add48 u_add_code_new (
      .clk_i(clk_i),
      .a_i  (code_d7),
      .b_i  (wide_t'(term_q[GainD2])),
      .sum_o(code_new)
  );

  hwk_loop_delay #(
      .data_t(wide_t),
      .Stages(2)
  ) u_delay_d1 (
      .clk_i (clk_i),
      .data_i(wide_t'(term_q[GainD1])),
      .data_o(d1_d9)
  );

  hwk_loop_add48 u_add_code_sum (
      .clk_i(clk_i),
      .a_i  (code_new),
      .b_i  (d1_d9),
      .sum_o(code_sum)
  );

  // outputs, 21 cycles after the inputs
  accel_t accel_out;
  wide_t freq_out;
  wide_t code_out;
  logic signed [31:0] code_part_out;

  hwk_loop_delay #(
      .data_t(accel_t),
      .Stages(8)
  ) u_delay_accel_out (
      .clk_i (clk_i),
      .data_i(accel_new_q),
      .data_o(accel_out)
  );

  hwk_loop_delay #(
      .data_t(wide_t),
      .Stages(3)
  ) u_delay_freq_out (
      .clk_i (clk_i),
      .data_i(freq_new),
      .data_o(freq_out)
  );

  hwk_loop_delay #(
      .data_t(wide_t),
      .Stages(10)
  ) u_delay_code_out (
      .clk_i (clk_i),
      .data_i(code_new),
      .data_o(code_out)
  );

  hwk_loop_delay #(
      .data_t(word_t),
      .Stages(8)
  ) u_delay_code_part (
      .clk_i (clk_i),
      .data_i(32'(code_sum >>> 16)),
      .data_o(code_part_out)
  );

  always_ff @(posedge clk_i) begin
    accel_o <= accel_out;
    freq_o <= freq_out;
    code_o <= code_out;
    code_part_o <= code_part_out;
    carr_rate_o <= carr_rate_q;
  end

  assign doppler_o = doppler_q;

  `HWK_ASSERT_KNOWN(valid_known_a, valid_q, clk_i, rst_ni)
  `HWK_ASSERT(long_aligned_a, long_valid == {2{valid_q[MulLatency]}}, clk_i, rst_ni)
  `HWK_ASSERT(gain_aligned_a, gain_valid == {NumGains{valid_q[2*MulLatency]}}, clk_i, rst_ni)
  `HWK_ASSERT(accel_long_aligned_a, accel_long_valid == valid_q[14], clk_i, rst_ni)

endmodule
