module formal_fft_input
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input fft_sched_t sched_fwd_i,
    input fft_sched_t sched_inv_i,
    input logic       in_valid_i,
    input fft_meta_t  in_meta_i,
    input fft_word_t  in_data_i
);

  localparam int unsigned BufOut = InBufLatency;
  localparam int unsigned RecordOut = BufOut + 1;
  localparam int unsigned PartOut = BufOut + PadDelay;
  localparam int unsigned SinceW = 11;
  localparam logic [SinceW-1:0] SinceMax = '1;

  logic         out_valid;
  logic         out_first;
  word_index_t  out_index;
  frame_ctl_t   out_ctl;
  fft_word_t    out_data;
  meta_record_t meta_record;
  exp_record_t  exp_record;

  hwk_fft_input dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sched_fwd_i  (sched_fwd_i),
      .sched_inv_i  (sched_inv_i),
      .in_valid_i   (in_valid_i),
      .in_meta_i    (in_meta_i),
      .in_data_i    (in_data_i),
      .out_valid_o  (out_valid),
      .out_first_o  (out_first),
      .out_index_o  (out_index),
      .out_ctl_o    (out_ctl),
      .out_data_o   (out_data),
      .meta_record_o(meta_record),
      .exp_record_o (exp_record)
  );

  logic unused;

  assign unused = ^{out_valid, out_index, out_data};

  // the part leaves reset one cycle after its port, through its entry register
  logic rst_n;

  assign rst_n = dut.u_rst_entry.rst_no;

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

  // frames of 512 words in consecutive cycles at the port
  word_index_t word_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (in_valid_i) begin
      word_q <= word_q + 1'b1;
    end
  end

  always_comb begin
    assume (started_q || !rst_ni);
    assume (rst_n || !in_valid_i);
    assume ((word_q == '0) || in_valid_i);
  end

  // the port one cycle later, where the frame's time is counted from
  logic        valid_q;
  word_index_t index_q;
  fft_word_t   data_q;
  fft_meta_t   meta_q;
  fft_sched_t  sched_q;
  logic        first;
  logic        last;
  norm_t       word_norm;
  norm_t       norm_q;
  norm_t       frame_norm;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      index_q <= '0;
      data_q  <= '0;
      meta_q  <= '0;
      sched_q <= '0;
    end else begin
      valid_q <= in_valid_i;
      index_q <= word_q;
      data_q  <= in_data_i;
      meta_q  <= in_meta_i;
      sched_q <= in_meta_i.inverse ? sched_inv_i : sched_fwd_i;
    end
  end

  assign first = valid_q && (index_q == '0);
  assign last  = valid_q && (index_q == word_index_t'(FftWords - 1));

  always_comb begin
    word_norm = norm_t'(FftDataW - 1);
    for (int l = 0; l < FftLanes; l++) begin
      if (clrsb(data_q[l].re) < word_norm) begin
        word_norm = clrsb(data_q[l].re);
      end
      if (clrsb(data_q[l].im) < word_norm) begin
        word_norm = clrsb(data_q[l].im);
      end
    end
  end

  assign frame_norm = (!first && (norm_q < word_norm)) ? norm_q : word_norm;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      norm_q <= '0;
    end else if (valid_q) begin
      norm_q <= frame_norm;
    end
  end

  // the newest two frames, each with the cycles since its word 0 left the port register
  logic                    cur_q;
  logic                    prev_q;
  logic       [SinceW-1:0] cur_since_q;
  logic       [SinceW-1:0] prev_since_q;
  fft_meta_t               cur_meta_q;
  fft_meta_t               prev_meta_q;
  fft_sched_t              cur_sched_q;
  fft_sched_t              prev_sched_q;
  frame_id_t               cur_id_q;
  frame_id_t               prev_id_q;
  norm_t                   cur_norm_q;
  norm_t                   prev_norm_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cur_q        <= 1'b0;
      prev_q       <= 1'b0;
      cur_since_q  <= '0;
      prev_since_q <= '0;
      cur_meta_q   <= '0;
      prev_meta_q  <= '0;
      cur_sched_q  <= '0;
      prev_sched_q <= '0;
      cur_id_q     <= '0;
      prev_id_q    <= '0;
      cur_norm_q   <= '0;
      prev_norm_q  <= '0;
    end else begin
      if (first) begin
        cur_q        <= 1'b1;
        prev_q       <= cur_q;
        cur_since_q  <= SinceW'(1);
        prev_since_q <= older(cur_since_q);
        cur_meta_q   <= meta_q;
        prev_meta_q  <= cur_meta_q;
        cur_sched_q  <= sched_q;
        prev_sched_q <= cur_sched_q;
        cur_id_q     <= meta_record.id;
        prev_id_q    <= cur_id_q;
        prev_norm_q  <= cur_norm_q;
      end else begin
        cur_since_q  <= older(cur_since_q);
        prev_since_q <= older(prev_since_q);
      end
      if (last) begin
        cur_norm_q <= frame_norm;
      end
    end
  end

  function automatic fft_exp_t exponent(fft_sched_t sched, norm_t norm);
    return fft_exp_t'($countones(sched)) - fft_exp_t'(norm);
  endfunction

  frame_ctl_t cur_ctl;
  frame_ctl_t prev_ctl;
  fft_exp_t   cur_exp;
  fft_exp_t   prev_exp;
  logic       cur_record;
  logic       prev_record;
  logic       cur_out;
  logic       prev_out;

  assign cur_ctl     = '{id: cur_id_q, inverse: cur_meta_q.inverse, shift: cur_sched_q};
  assign prev_ctl    = '{id: prev_id_q, inverse: prev_meta_q.inverse, shift: prev_sched_q};
  assign cur_exp     = exponent(cur_sched_q, cur_norm_q);
  assign prev_exp    = exponent(prev_sched_q, prev_norm_q);
  assign cur_record  = cur_q && (32'(cur_since_q) == RecordOut);
  assign prev_record = prev_q && (32'(prev_since_q) == RecordOut);
  assign cur_out     = cur_q && (32'(cur_since_q) == PartOut);
  assign prev_out    = prev_q && (32'(prev_since_q) == PartOut);

  always_comb begin
    if (rst_n) begin
      // each frame writes its metadata record as word 0 enters, its exponent record once and
      // with the same id, and leaves the part once with that id, its direction and its schedule
      assert (meta_record.valid == first);
      assert (!first || (meta_record.meta == meta_q));
      assert (!cur_q || !prev_q || (cur_id_q != prev_id_q));
      assert (exp_record.valid == (cur_record || prev_record));
      assert (!cur_record || ((exp_record.id == cur_id_q) && (exp_record.exponent == cur_exp)));
      assert (!prev_record || ((exp_record.id == prev_id_q) && (exp_record.exponent == prev_exp)));
      assert (out_first == (cur_out || prev_out));
      assert (!cur_out || (out_ctl == cur_ctl));
      assert (!prev_out || (out_ctl == prev_ctl));
    end
  end

  // induction helpers
  logic cur_pending;
  logic prev_pending;
  logic cur_pad;
  logic prev_pad;

  assign cur_pending = cur_q && (32'(cur_since_q) > FftWords) && (32'(cur_since_q) < BufOut);
  assign prev_pending = prev_q && (32'(prev_since_q) > FftWords) && (32'(prev_since_q) < BufOut);
  assign cur_pad = cur_q && (32'(cur_since_q) > BufOut) && (32'(cur_since_q) < PartOut);
  assign prev_pad = prev_q && (32'(prev_since_q) > BufOut) && (32'(prev_since_q) < PartOut);

  always_comb begin
    if (rst_n) begin
      assert (!cur_q || (cur_since_q != '0));
      assert (!prev_q || cur_q);
      assert (!prev_q || (prev_since_q == SinceMax)
              || (32'(prev_since_q) >= 32'(cur_since_q) + FftWords));
      assert (!prev_q || (prev_id_q + 1'b1 == cur_id_q));
      assert (!cur_q || (dut.next_id_q == cur_id_q + 1'b1) || first);
      assert (!first || (dut.next_id_q == (cur_q ? cur_id_q + 1'b1 : '0)));
      assert (cur_q || (dut.next_id_q == '0));
      assert (dut.in_valid_q == valid_q);
      assert (dut.in_count_q == index_q);
      assert (dut.count_zero_q == (dut.in_count_q == '0));
      assert (dut.count_last_q == (dut.in_count_q == word_index_t'(FftWords - 1)));
      assert (dut.in_first_q == first);
      assert ((index_q == '0) || valid_q);
      assert (cur_q || (index_q == '0));
      assert (!cur_q || (32'(cur_since_q) >= FftWords) || (32'(index_q) == 32'(cur_since_q)));
      assert (!cur_q || (32'(cur_since_q) < FftWords) || (index_q == '0));

      // input buffer
      assert (dut.u_inbuf.write_index_q == index_q);
      assert ((index_q == '0) || (dut.u_inbuf.write_ctl_q == cur_ctl));
      assert ((index_q == '0) || (leading_zeros(dut.u_inbuf.peak_q) == norm_q));
      assert (dut.u_inbuf.read_start_q == (cur_q && (32'(cur_since_q) == FftWords)));
      assert (!cur_q || (32'(cur_since_q) < FftWords)
              || ((dut.u_inbuf.read_ctl_q == cur_ctl) && (dut.u_inbuf.read_norm_q == cur_norm_q)));
      assert (!cur_q || (32'(cur_since_q) >= FftWords) || !prev_q
              || ((dut.u_inbuf.read_ctl_q == prev_ctl) && (dut.u_inbuf.read_norm_q == prev_norm_q)));
      assert (dut.u_inbuf.u_out_frame.g_count.pending_q == (cur_pending || prev_pending));
      assert (!cur_pending
              || ((32'(dut.u_inbuf.u_out_frame.g_count.count_q) == BufOut - 32'(cur_since_q))
              && (dut.u_inbuf.u_out_frame.g_count.pending_ctl_q == cur_ctl)));
      assert (!prev_pending
              || ((32'(dut.u_inbuf.u_out_frame.g_count.count_q) == BufOut - 32'(prev_since_q))
              && (dut.u_inbuf.u_out_frame.g_count.pending_ctl_q == prev_ctl)));
      for (int k = 0; k < 3; k++) begin
        if (cur_q && (32'(cur_since_q) > FftWords + k) && (32'(cur_since_q) <= BufOut + k)) begin
          assert (dut.u_inbuf.norm_line_q[k] == cur_norm_q);
        end
        if (prev_q && (32'(prev_since_q) > FftWords + k) && (32'(prev_since_q) <= BufOut + k)) begin
          assert (dut.u_inbuf.norm_line_q[k] == prev_norm_q);
        end
      end
      assert (dut.u_inbuf.out_first_o == ((cur_q && (32'(cur_since_q) == BufOut))
              || (prev_q && (32'(prev_since_q) == BufOut))));
      assert (!(cur_q && (32'(cur_since_q) == BufOut)) || (dut.u_inbuf.out_ctl_o == cur_ctl));
      assert (!(prev_q && (32'(prev_since_q) == BufOut)) || (dut.u_inbuf.out_ctl_o == prev_ctl));

      // pad line
      assert (dut.u_pad_frame.g_count.pending_q == (cur_pad || prev_pad));
      assert (!cur_pad || ((32'(dut.u_pad_frame.g_count.count_q) == PartOut - 32'(cur_since_q))
              && (dut.u_pad_frame.g_count.pending_ctl_q == cur_ctl)));
      assert (!prev_pad || ((32'(dut.u_pad_frame.g_count.count_q) == PartOut - 32'(prev_since_q))
              && (dut.u_pad_frame.g_count.pending_ctl_q == prev_ctl)));
    end
  end

endmodule
