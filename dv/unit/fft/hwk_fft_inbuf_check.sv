`include "hwk_assert.svh"

module hwk_fft_inbuf_check
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_valid_i,
    input logic       in_first_i,
    input frame_ctl_t in_ctl_i,
    input fft_word_t  in_data_i,
    input logic       out_first_o,
    input frame_ctl_t out_ctl_o,
    input norm_t      out_norm_o
);

  localparam int unsigned Latency = InBufLatency;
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

  // normalization of the frame coming in
  word_index_t word_q;
  logic        in_last;
  norm_t       word_norm;
  norm_t       norm_q;
  norm_t       frame_norm;

  assign in_last = in_valid_i && (word_q == word_index_t'(FftWords - 1));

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

  assign frame_norm = (!in_first_i && (norm_q < word_norm)) ? norm_q : word_norm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      norm_q <= '0;
    end else if (in_valid_i) begin
      word_q <= word_q + 1'b1;
      norm_q <= frame_norm;
    end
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
      if (in_first_i) begin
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

  `HWK_ASSERT(inbuf_first_a, out_first_o == (cur_out || prev_out), clk_i, rst_ni)
  `HWK_ASSERT(inbuf_cur_a, cur_out |-> (out_ctl_o == cur_ctl_q) && (out_norm_o == cur_norm_q),
              clk_i, rst_ni)
  `HWK_ASSERT(inbuf_prev_a, prev_out |-> (out_ctl_o == prev_ctl_q) && (out_norm_o == prev_norm_q),
              clk_i, rst_ni)

endmodule

bind hwk_fft_inbuf hwk_fft_inbuf_check u_check (.*);
