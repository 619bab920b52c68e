`include "hwk_assert.svh"

module hwk_lock_cn0
  import hwk_pkg::*;
  import hwk_lock_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  channel_t             chan_i,
    input  logic     [Sum2W-1:0] sum2_i,
    input  logic     [Sum4W-1:0] sum4_i,
    input  logic     [SpanW-1:0] span_i,
    input  logic     [ WinW-1:0] win_i,
    input  logic                 kill_valid_i,
    input  channel_t             kill_chan_i,
    input  channel_t             probe_chan_i,
    output logic                 probe_hit_o,
    output logic                 done_o,
    output channel_t             done_chan_o,
    output cn0_t                 cn0_o
);

  localparam int unsigned MantW = 20;
  localparam int unsigned RootW = MantW + 1;
  localparam int unsigned Depth = RootW + 18;
  localparam int unsigned ExpW = 5;
  localparam int unsigned DiscrW = 2 * RootW;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned LogDiffW = LogW + 3;
  localparam int unsigned ScaleW = 17;
  localparam int unsigned ProdW = LogDiffW + ScaleW;
  localparam int unsigned AccumW = ProdW + 1;
  localparam logic signed [ScaleW-1:0] DbPerLog = 17'sd49321;
  localparam logic signed [AccumW-1:0] DbOffset = AccumW'(64'sd1210307627 + 64'sd32768);
  localparam logic [DiscrW-1:0] DiscrMax = '1;

  // stage tags
  logic [Depth:1] valid_q;
  channel_t [Depth:1] chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q[1] <= start_i && !(kill_valid_i && chan_i == kill_chan_i);
      for (int unsigned k = 2; k <= Depth; k++) begin
        valid_q[k] <= valid_q[k-1] && !(kill_valid_i && chan_q[k-1] == kill_chan_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    chan_q[1] <= chan_i;
    for (int unsigned k = 2; k <= Depth; k++) begin
      chan_q[k] <= chan_q[k-1];
    end
  end

  always_comb begin
    probe_hit_o = 1'b0;
    for (int unsigned k = 1; k <= Depth; k++) begin
      if (valid_q[k] && chan_q[k] == probe_chan_i) begin
        probe_hit_o = 1'b1;
      end
    end
  end

  // window sums
  logic [Sum2W-1:0] sum2_q1;
  logic [Sum4W-1:0] sum4_q1;
  logic [SpanW-1:0] span_q1;
  logic [ WinW-1:0] win_q1;

  always_ff @(posedge clk_i) begin
    sum2_q1 <= sum2_i;
    sum4_q1 <= sum4_i;
    span_q1 <= span_i;
    win_q1  <= win_i;
  end

  // normalization exponent
  logic [ ExpW-1:0] msb;
  logic [ ExpW-1:0] exp_q2;
  logic [Sum2W-1:0] sum2_q2;
  logic [Sum4W-1:0] sum4_q2;
  logic [ WinW-1:0] win_q2;

  always_comb begin
    msb = '0;
    for (int unsigned k = 0; k < Sum2W; k++) begin
      if (sum2_q1[k]) begin
        msb = ExpW'(k);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    exp_q2  <= (msb > ExpW'(MantW - 1)) ? msb - ExpW'(MantW - 1) : '0;
    sum2_q2 <= sum2_q1;
    sum4_q2 <= sum4_q1;
    win_q2  <= win_q1;
  end

  // mantissa and the shift of the fourth moment
  logic [MantW-1:0] mant_q3;
  logic signed [ShiftW-1:0] shift_q3;
  logic [Sum4W-1:0] sum4_q3;

  always_ff @(posedge clk_i) begin
    mant_q3  <= MantW'(sum2_q2 >> exp_q2);
    shift_q3 <= $signed(ShiftW'(win_q2)) - $signed(ShiftW'({exp_q2, 1'b0}));
    sum4_q3  <= sum4_q2;
  end

  logic [Sum4W-1:0] sum4_q4;
  logic [3:0] left_q4;

  always_ff @(posedge clk_i) begin
    if (shift_q3 < 0) begin
      sum4_q4 <= sum4_q3 >> (-shift_q3);
      left_q4 <= '0;
    end else begin
      sum4_q4 <= sum4_q3;
      left_q4 <= 4'($unsigned(shift_q3));
    end
  end

  // saturating left shift, at most MaxWin places
  logic [DiscrW-1:0] fourth_q5;
  logic [DiscrW-1:0] fourth_q6;
  logic [Sum4W+MaxWin-1:0] fourth_wide;

  assign fourth_wide = (Sum4W + MaxWin)'(sum4_q4) << left_q4;

  always_ff @(posedge clk_i) begin
    fourth_q5 <= (fourth_wide > (Sum4W + MaxWin)'(DiscrMax)) ? DiscrMax : DiscrW'(fourth_wide);
    fourth_q6 <= fourth_q5;
  end

  // twice the squared mantissa, ready in stage 6
  logic signed [2*MantW+1:0] mant_sq;

  hwk_lock_mul #(
      .AW(MantW + 1),
      .BW(MantW + 1)
  ) u_mant_sq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, mant_q3})),
      .b_i   ($signed({1'b0, mant_q3})),
      .p_o   (mant_sq)
  );

  logic [DiscrW-1:0] twice_square;
  logic [DiscrW-1:0] discr_q7;

  assign twice_square = $unsigned(mant_sq) << 1;

  always_ff @(posedge clk_i) begin
    discr_q7 <= (twice_square > fourth_q6) ? twice_square - fourth_q6 : '0;
  end

  // square root, one bit per stage
  logic [RootW-1:0] root;

  hwk_lock_isqrt #(
      .RootW(RootW)
  ) u_sqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(discr_q7),
      .root_o (root)
  );

  logic [MantW-1:0] mant_at_root;

  hwk_lock_delay #(
      .Width(MantW),
      .Depth(RootW + 4)
  ) u_mant_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(mant_q3),
      .data_o(mant_at_root)
  );

  logic [SpanW-1:0] span_at_log;

  hwk_lock_delay #(
      .Width(SpanW),
      .Depth(RootW + 7)
  ) u_span_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(span_q1),
      .data_o(span_at_log)
  );

  logic [WinW-1:0] win_at_log;

  hwk_lock_delay #(
      .Width(WinW),
      .Depth(RootW + 10)
  ) u_win_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(win_q1),
      .data_o(win_at_log)
  );

  // signal and noise terms
  logic [RootW-1:0] root_q;
  logic [RootW-1:0] noise_q;
  logic zero_q;
  logic full_q;

  always_ff @(posedge clk_i) begin
    root_q  <= root;
    noise_q <= RootW'(mant_at_root) - root;
    zero_q  <= (root == '0);
    full_q  <= (root >= RootW'(mant_at_root));
  end

  // logarithms
  logic [LogW-1:0] log_root;
  logic [LogW-1:0] log_noise;
  logic [LogW-1:0] log_span;

  hwk_lock_log2 #(
      .InW(32)
  ) u_log_root (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(32'(root_q)),
      .log_o  (log_root)
  );

  hwk_lock_log2 #(
      .InW(32)
  ) u_log_noise (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(32'(noise_q)),
      .log_o  (log_noise)
  );

  hwk_lock_log2 #(
      .InW(SpanW)
  ) u_log_span (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(span_at_log),
      .log_o  (log_span)
  );

  logic [1:0] flags_at_scale;

  hwk_lock_delay #(
      .Width(2),
      .Depth(9)
  ) u_flag_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({zero_q, full_q}),
      .data_o(flags_at_scale)
  );

  // log ratio in 2^-10 of a bit
  logic signed [LogDiffW-1:0] ratio_q;
  logic signed [LogDiffW-1:0] time_q;
  logic signed [LogDiffW-1:0] log_q;

  always_ff @(posedge clk_i) begin
    ratio_q <= $signed(LogDiffW'(log_root)) - $signed(LogDiffW'(log_noise));
    time_q  <= $signed(LogDiffW'({win_at_log, 10'b0})) - $signed(LogDiffW'(log_span));
    log_q   <= ratio_q + time_q;
  end

  // scale to 2^-8 dB-Hz
  logic signed [ProdW-1:0] db;
  logic signed [AccumW-17:0] db_q;
  cn0_t cn0_q;

  hwk_lock_mul #(
      .AW(LogDiffW),
      .BW(ScaleW)
  ) u_scale (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (log_q),
      .b_i   (DbPerLog),
      .p_o   (db)
  );

  always_ff @(posedge clk_i) begin
    db_q <= (AccumW - 16)'((AccumW'(db) + DbOffset) >>> 16);
  end

  always_ff @(posedge clk_i) begin
    if (flags_at_scale[1]) begin
      cn0_q <= '0;
    end else if (flags_at_scale[0]) begin
      cn0_q <= '1;
    end else if (db_q < 0) begin
      cn0_q <= '0;
    end else if (db_q > $signed((AccumW - 16)'({Cn0W{1'b1}}))) begin
      cn0_q <= '1;
    end else begin
      cn0_q <= Cn0W'($unsigned(db_q));
    end
  end

  assign done_o      = valid_q[Depth] && !(kill_valid_i && chan_q[Depth] == kill_chan_i);
  assign done_chan_o = chan_q[Depth];
  assign cn0_o       = cn0_q;

  `HWK_ASSERT(window_range_a, start_i |-> (win_i <= WinW'(MaxWin)), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(done_known_a, done_o, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(cn0_known_a, done_o ? cn0_o : '0, clk_i, rst_ni)

endmodule
