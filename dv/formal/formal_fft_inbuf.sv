module formal_fft_inbuf
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_valid_i,
    input frame_ctl_t in_ctl_i,
    input fft_word_t  in_data_i
);

  localparam int unsigned Latency = InBufLatency;
  localparam int unsigned SinceW = 11;
  localparam logic [SinceW-1:0] SinceMax = '1;

  logic        in_first;
  logic        out_valid;
  logic        out_first;
  word_index_t out_index;
  frame_ctl_t  out_ctl;
  norm_t       out_norm;
  fft_word_t   out_data;

  hwk_fft_inbuf dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_first_i (in_first),
      .in_ctl_i   (in_ctl_i),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_first_o(out_first),
      .out_index_o(out_index),
      .out_ctl_o  (out_ctl),
      .out_norm_o (out_norm),
      .out_data_o (out_data)
  );

  logic unused;

  assign unused = ^{out_valid, out_index, out_data};

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  function automatic norm_t clrsb(fft_data_t value);
    norm_t count;
    logic  same;
    count = '0;
    same  = 1'b1;
    for (int b = FftDataW - 2; b >= 0; b--) begin
      same  = same && (value[b] == value[FftDataW-1]);
      count = count + norm_t'(same);
    end
    return count;
  endfunction

  function automatic logic [SinceW-1:0] older(logic [SinceW-1:0] since);
    return (since == SinceMax) ? since : since + 1'b1;
  endfunction

  // input frames of 512 words in consecutive cycles, and the normalization of each
  word_index_t word_q;
  logic        in_last;
  norm_t       word_norm;
  norm_t       norm_q;
  norm_t       frame_norm;

  assign in_first = in_valid_i && (word_q == '0);
  assign in_last  = in_valid_i && (word_q == word_index_t'(FftWords - 1));

  always_comb begin
    word_norm = norm_t'(FftDataW - 1);
    for (int l = 0; l < FftLanes; l++) begin
      if (clrsb(in_data_i[l].re) < word_norm) begin
        word_norm = clrsb(in_data_i[l].re);
      end
      if (clrsb(in_data_i[l].im) < word_norm) begin
        word_norm = clrsb(in_data_i[l].im);
      end
    end
  end

  assign frame_norm = (!in_first && (norm_q < word_norm)) ? norm_q : word_norm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      norm_q <= '0;
    end else if (in_valid_i) begin
      word_q <= word_q + 1'b1;
      norm_q <= frame_norm;
    end
  end

  always_comb begin
    assume (started_q || !rst_ni);
    assume ((word_q == '0) || in_valid_i);
  end

  // the newest two frames in, each with the cycles since its word 0
  logic                    cur_q;
  logic                    prev_q;
  logic       [SinceW-1:0] cur_since_q;
  logic       [SinceW-1:0] prev_since_q;
  frame_ctl_t              cur_ctl_q;
  frame_ctl_t              prev_ctl_q;
  norm_t                   cur_norm_q;
  norm_t                   prev_norm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q        <= 1'b0;
      prev_q       <= 1'b0;
      cur_since_q  <= '0;
      prev_since_q <= '0;
      cur_ctl_q    <= '0;
      prev_ctl_q   <= '0;
      cur_norm_q   <= '0;
      prev_norm_q  <= '0;
    end else begin
      if (in_first) begin
        cur_q        <= 1'b1;
        prev_q       <= cur_q;
        cur_since_q  <= SinceW'(1);
        prev_since_q <= older(cur_since_q);
        cur_ctl_q    <= in_ctl_i;
        prev_ctl_q   <= cur_ctl_q;
        prev_norm_q  <= cur_norm_q;
      end else begin
        cur_since_q  <= older(cur_since_q);
        prev_since_q <= older(prev_since_q);
      end
      if (in_last) begin
        cur_norm_q <= frame_norm;
      end
    end
  end

  logic cur_out;
  logic prev_out;

  assign cur_out  = cur_q && (32'(cur_since_q) == Latency);
  assign prev_out = prev_q && (32'(prev_since_q) == Latency);

  always_comb begin
    if (rst_ni) begin
      // every frame leaves once, 515 cycles after its word 0, with its control record and the
      // normalization of its own samples
      assert (out_first == (cur_out || prev_out));
      assert (!cur_out || ((out_ctl == cur_ctl_q) && (out_norm == cur_norm_q)));
      assert (!prev_out || ((out_ctl == prev_ctl_q) && (out_norm == prev_norm_q)));
    end
  end

  // induction helpers
  logic cur_pending;
  logic prev_pending;

  assign cur_pending  = cur_q && (32'(cur_since_q) > FftWords) && (32'(cur_since_q) < Latency);
  assign prev_pending = prev_q && (32'(prev_since_q) > FftWords) && (32'(prev_since_q) < Latency);

  always_comb begin
    if (rst_ni) begin
      assert (!cur_q || (cur_since_q != '0));
      assert (!prev_q || cur_q);
      assert (!prev_q || (prev_since_q == SinceMax)
              || (32'(prev_since_q) >= 32'(cur_since_q) + FftWords));
      assert (cur_q || (word_q == '0));
      assert (!cur_q || (32'(cur_since_q) >= FftWords) || (32'(word_q) == 32'(cur_since_q)));
      assert (!cur_q || (32'(cur_since_q) < FftWords) || (word_q == '0));
      assert (dut.write_index_q == word_q);
      assert ((word_q == '0) || (dut.write_ctl_q == cur_ctl_q));
      assert ((word_q == '0) || (leading_zeros(dut.peak_q) == norm_q));
      assert (dut.read_start_q == (cur_q && (32'(cur_since_q) == FftWords)));
      assert (!cur_q || (32'(cur_since_q) < FftWords)
              || ((dut.read_ctl_q == cur_ctl_q) && (dut.read_norm_q == cur_norm_q)));
      assert (!cur_q || (32'(cur_since_q) >= FftWords) || !prev_q
              || ((dut.read_ctl_q == prev_ctl_q) && (dut.read_norm_q == prev_norm_q)));
      assert (dut.u_out_frame.g_count.pending_q == (cur_pending || prev_pending));
      assert (!cur_pending || ((32'(dut.u_out_frame.g_count.count_q) == Latency - 32'(cur_since_q))
              && (dut.u_out_frame.g_count.pending_ctl_q == cur_ctl_q)));
      assert (!prev_pending
              || ((32'(dut.u_out_frame.g_count.count_q) == Latency - 32'(prev_since_q))
              && (dut.u_out_frame.g_count.pending_ctl_q == prev_ctl_q)));
      for (int k = 0; k < 3; k++) begin
        if (cur_q && (32'(cur_since_q) > FftWords + k) && (32'(cur_since_q) <= Latency + k)) begin
          assert (dut.norm_line_q[k] == cur_norm_q);
        end
        if (prev_q && (32'(prev_since_q) > FftWords + k) && (32'(prev_since_q) <= Latency + k))
        begin
          assert (dut.norm_line_q[k] == prev_norm_q);
        end
      end
    end
  end

endmodule
