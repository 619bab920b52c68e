`include "hwk_assert.svh"

module hwk_fft_input
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  fft_sched_t   sched_fwd_i,
    input  fft_sched_t   sched_inv_i,
    input  logic         in_valid_i,
    input  fft_meta_t    in_meta_i,
    input  fft_word_t    in_data_i,
    output logic         out_valid_o,
    output logic         out_first_o,
    output word_index_t  out_index_o,
    output frame_ctl_t   out_ctl_o,
    output fft_word_t    out_data_o,
    output meta_record_t meta_record_o,
    output exp_record_t  exp_record_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // input port
  logic         in_valid_q;
  logic         in_first_q;
  frame_ctl_t   in_ctl_q;
  fft_meta_t    in_meta_q;
  fft_word_t    in_data_q;
  word_index_t  in_count_q;
  logic         count_zero_q;
  logic         count_last_q;
  logic         in_start;
  frame_id_t    next_id_q;
  frame_ctl_t   in_ctl;

  // input buffer
  logic         buf_valid;
  logic         buf_first;
  word_index_t  buf_index;
  frame_ctl_t   buf_ctl;
  norm_t        buf_norm;
  fft_word_t    buf_data;
  exp_record_t  exp_record_q;
  shift_count_t shift_count;

  // schedule and id sampled with word 0
  // The control and metadata registers load on every cycle, because the buffer
  // and the record take them only with the first word. The word count runs one
  // cycle behind the port, so the input valid drives only the first-word flag.
  assign in_ctl.id      = next_id_q;
  assign in_ctl.inverse = in_meta_i.inverse;
  assign in_ctl.shift   = in_meta_i.inverse ? sched_inv_i : sched_fwd_i;
  assign in_start       = in_valid_q ? count_last_q : count_zero_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q   <= 1'b0;
      in_first_q   <= 1'b0;
      in_ctl_q     <= '0;
      in_meta_q    <= '0;
      in_count_q   <= '0;
      count_zero_q <= 1'b1;
      count_last_q <= 1'b0;
      next_id_q    <= '0;
    end else begin
      in_valid_q <= in_valid_i;
      in_first_q <= in_valid_i && in_start;
      in_ctl_q   <= in_ctl;
      in_meta_q  <= in_meta_i;
      if (in_valid_q) begin
        in_count_q   <= in_count_q + word_index_t'(1);
        count_zero_q <= count_last_q;
        count_last_q <= (in_count_q == word_index_t'(FftWords - 2));
      end
      if (in_first_q) begin
        next_id_q <= next_id_q + frame_id_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= in_data_i;
  end

  hwk_fft_inbuf u_inbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid_q),
      .in_first_i (in_first_q),
      .in_ctl_i   (in_ctl_q),
      .in_data_i  (in_data_q),
      .out_valid_o(buf_valid),
      .out_first_o(buf_first),
      .out_index_o(buf_index),
      .out_ctl_o  (buf_ctl),
      .out_norm_o (buf_norm),
      .out_data_o (buf_data)
  );

  // pad to exactly four frame times
  // The ram line takes an even delay, so the odd pad ends in a register.
  fft_word_t pad_data;
  fft_word_t pad_data_q;

  hwk_fft_delay #(
      .Width($bits(fft_word_t)),
      .Delay(PadDelay - 1)
  ) u_pad (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i(buf_data),
      .data_o(pad_data)
  );

  always_ff @(posedge clk_i) begin
    pad_data_q <= pad_data;
  end

  assign out_data_o = pad_data_q;

  hwk_fft_frame_delay #(
      .Delay(PadDelay)
  ) u_pad_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .first_i(buf_first),
      .ctl_i  (buf_ctl),
      .valid_o(out_valid_o),
      .first_o(out_first_o),
      .index_o(out_index_o),
      .ctl_o  (out_ctl_o)
  );

  // frame records, the metadata as word 0 enters and the exponent once the
  // normalization is known
  assign shift_count = shift_count_t'($countones(buf_ctl.shift));

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      exp_record_q <= '0;
    end else begin
      exp_record_q.valid    <= buf_first;
      exp_record_q.id       <= buf_ctl.id;
      exp_record_q.exponent <= fft_exp_t'(shift_count) - fft_exp_t'(buf_norm);
    end
  end

  assign meta_record_o.valid = in_first_q;
  assign meta_record_o.id    = in_ctl_q.id;
  assign meta_record_o.meta  = in_meta_q;
  assign exp_record_o        = exp_record_q;

  // a started frame must continue on every cycle until its last word
  `HWK_ASSERT(input_contract_a, !in_start |-> in_valid_i, clk_i, rst_ni)
  `HWK_ASSERT(
      count_flags_a,
      count_zero_q == (in_count_q == '0) && count_last_q == (in_count_q == word_index_t'(FftWords - 1)),
      clk_i, rst_ni)
  `HWK_ASSERT(buf_first_a, buf_first |-> buf_valid && (buf_index == '0), clk_i, rst_ni)

endmodule
