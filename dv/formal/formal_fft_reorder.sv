module formal_fft_reorder
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_valid_i,
    input frame_ctl_t in_ctl_i,
    input fft_word_t  in_data_i
);

  localparam int unsigned Latency = ReorderLatency;
  localparam int unsigned SinceW = 11;
  localparam logic [SinceW-1:0] SinceMax = '1;

  logic        in_first;
  word_index_t word_q;
  logic        out_valid;
  logic        out_first;
  frame_ctl_t  out_ctl;
  fft_word_t   out_data;

  hwk_fft_reorder dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_first_i (in_first),
      .in_index_i (word_q),
      .in_ctl_i   (in_ctl_i),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_first_o(out_first),
      .out_ctl_o  (out_ctl),
      .out_data_o (out_data)
  );

  logic unused;

  assign unused = ^{out_valid, out_data};

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  function automatic logic [SinceW-1:0] older(logic [SinceW-1:0] since);
    return (since == SinceMax) ? since : since + 1'b1;
  endfunction

  // input frames of 512 words in consecutive cycles
  assign in_first = in_valid_i && (word_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else if (in_valid_i) begin
      word_q <= word_q + 1'b1;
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
    end else begin
      if (in_first) begin
        cur_q        <= 1'b1;
        prev_q       <= cur_q;
        cur_since_q  <= SinceW'(1);
        prev_since_q <= older(cur_since_q);
        cur_ctl_q    <= in_ctl_i;
        prev_ctl_q   <= cur_ctl_q;
      end else begin
        cur_since_q  <= older(cur_since_q);
        prev_since_q <= older(prev_since_q);
      end
    end
  end

  logic cur_out;
  logic prev_out;

  assign cur_out  = cur_q && (32'(cur_since_q) == Latency);
  assign prev_out = prev_q && (32'(prev_since_q) == Latency);

  always_comb begin
    if (rst_ni) begin
      // every frame leaves once, 514 cycles after its word 0, with its control record
      assert (out_first == (cur_out || prev_out));
      assert (!cur_out || (out_ctl == cur_ctl_q));
      assert (!prev_out || (out_ctl == prev_ctl_q));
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
      assert ((word_q == '0) || (dut.write_ctl_q == cur_ctl_q));
      assert (dut.read_start_q == (cur_q && (32'(cur_since_q) == FftWords)));
      assert (!cur_q || (32'(cur_since_q) < FftWords) || (dut.read_ctl_q == cur_ctl_q));
      assert (!cur_q || (32'(cur_since_q) >= FftWords) || !prev_q
              || (dut.read_ctl_q == prev_ctl_q));
      assert (dut.u_out_frame.g_count.pending_q == (cur_pending || prev_pending));
      assert (!cur_pending || ((32'(dut.u_out_frame.g_count.count_q) == Latency - 32'(cur_since_q))
              && (dut.u_out_frame.g_count.pending_ctl_q == cur_ctl_q)));
      assert (!prev_pending
              || ((32'(dut.u_out_frame.g_count.count_q) == Latency - 32'(prev_since_q))
              && (dut.u_out_frame.g_count.pending_ctl_q == prev_ctl_q)));
    end
  end

endmodule
