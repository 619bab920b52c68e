`include "hwk_assert.svh"

module hwk_fft_input_check
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input fft_sched_t   sched_fwd_i,
    input fft_sched_t   sched_inv_i,
    input logic         in_valid_i,
    input fft_meta_t    in_meta_i,
    input fft_word_t    in_data_i,
    input logic         out_first_o,
    input frame_ctl_t   out_ctl_o,
    input meta_record_t meta_record_o,
    input exp_record_t  exp_record_o
);

  localparam int unsigned BufOut = InBufLatency;
  localparam int unsigned RecordOut = BufOut + 1;
  localparam int unsigned PartOut = BufOut + PadDelay;
  localparam int unsigned SinceW = 11;
  localparam logic [SinceW-1:0] SinceMax = '1;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else if (in_valid_i) begin
      word_q <= word_q + 1'b1;
    end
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
        cur_id_q     <= meta_record_o.id;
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

  `HWK_ASSERT(input_meta_a, meta_record_o.valid == first, clk_i, rst_ni)
  `HWK_ASSERT(input_meta_data_a, first |-> (meta_record_o.meta == meta_q), clk_i, rst_ni)
  `HWK_ASSERT(input_ids_a, cur_q && prev_q |-> (cur_id_q != prev_id_q), clk_i, rst_ni)
  `HWK_ASSERT(input_exp_a, exp_record_o.valid == (cur_record || prev_record), clk_i, rst_ni)
  `HWK_ASSERT(input_exp_cur_a,
              cur_record |-> (exp_record_o.id == cur_id_q) && (exp_record_o.exponent == cur_exp),
              clk_i, rst_ni)
  `HWK_ASSERT(input_exp_prev_a,
              prev_record |-> (exp_record_o.id == prev_id_q) && (exp_record_o.exponent == prev_exp),
              clk_i, rst_ni)
  `HWK_ASSERT(input_first_a, out_first_o == (cur_out || prev_out), clk_i, rst_ni)
  `HWK_ASSERT(input_ctl_cur_a, cur_out |-> (out_ctl_o == cur_ctl), clk_i, rst_ni)
  `HWK_ASSERT(input_ctl_prev_a, prev_out |-> (out_ctl_o == prev_ctl), clk_i, rst_ni)

endmodule

bind hwk_fft_input hwk_fft_input_check u_check (.*);
