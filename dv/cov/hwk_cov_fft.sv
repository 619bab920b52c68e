module hwk_cov_fft
  import hwk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input fft_sched_t sched_fwd_i,
    input fft_sched_t sched_inv_i,
    input logic       in_valid_i,
    input fft_meta_t  in_meta_i
);

  localparam int unsigned FrameWords = FftPoints / FftLanes;

  int unsigned word_q;
  logic        inverse_q;
  logic        framed_q;
  logic        rst_q;
  logic        mid_frame_q;
  logic        first;
  fft_sched_t  sched;

  assign first = in_valid_i && (word_q == 0);
  assign sched = in_meta_i.inverse ? sched_inv_i : sched_fwd_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q    <= 0;
      inverse_q <= 1'b0;
      framed_q  <= 1'b0;
    end else if (in_valid_i) begin
      word_q <= (word_q == FrameWords - 1) ? 0 : word_q + 1;
      if (first) begin
        inverse_q <= in_meta_i.inverse;
        framed_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rst_q       <= rst_ni;
    mid_frame_q <= word_q != 0;
  end

  // direction and schedule class of each frame
  forward_unshifted: cover property (@(posedge clk_i) first && !in_meta_i.inverse && (sched == '0));
  forward_partial: cover property (@(posedge clk_i) first && !in_meta_i.inverse && (sched != '0) &&
      (sched != '1));
  forward_all_shifted: cover property (@(posedge clk_i) first && !in_meta_i.inverse && (sched == '1));
  inverse_unshifted: cover property (@(posedge clk_i) first && in_meta_i.inverse && (sched == '0));
  inverse_partial: cover property (@(posedge clk_i) first && in_meta_i.inverse && (sched != '0) &&
      (sched != '1));
  inverse_all_shifted: cover property (@(posedge clk_i) first && in_meta_i.inverse && (sched == '1));
  direction_change: cover property (@(posedge clk_i) first && framed_q &&
      (in_meta_i.inverse != inverse_q));
  reset_in_frame: cover property (@(posedge clk_i) rst_q && !rst_ni && mid_frame_q);

endmodule

bind hwk_fft_top hwk_cov_fft u_cov_fft (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .sched_fwd_i(sched_fwd_i),
    .sched_inv_i(sched_inv_i),
    .in_valid_i (in_valid_i),
    .in_meta_i  (in_meta_i)
);
