`include "hwk_assert.svh"

module hwk_fft_top
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  fft_sched_t sched_fwd_i,
    input  fft_sched_t sched_inv_i,
    input  logic       in_valid_i,
    input  fft_meta_t  in_meta_i,
    input  fft_word_t  in_data_i,
    output logic       out_valid_o,
    output logic       out_first_o,
    output fft_meta_t  out_meta_o,
    output fft_exp_t   out_exp_o,
    output logic       out_sat_o,
    output fft_word_t  out_data_o
);

  function automatic int unsigned stage_delay(int unsigned stage);
    if (stage == 1) begin
      return 0;
    end
    if (stage == FftStages - 1) begin
      return 0;
    end
    if (stage == FftStages) begin
      return 1;
    end
    return 1 << (FftStages - 1 - stage);
  endfunction

  function automatic int unsigned stage_latency(int unsigned stage);
    if (stage == FftStages - 1) begin
      return 7;
    end
    if (stage == FftStages) begin
      return stage_delay(stage) + 1;
    end
    if (stage % 2 == 0) begin
      return 2 * stage_delay(stage) + 10;
    end
    return stage_delay(stage) + 2;
  endfunction

  function automatic int unsigned pipeline_latency();
    int unsigned total;
    total = 0;
    for (int unsigned s = 1; s <= FftStages; s++) begin
      total += stage_latency(s);
    end
    return total;
  endfunction

  // The input port, the input buffer, the stages, the reorder buffer and the
  // output register leave this much of the four frame times to the pad line.
  localparam int unsigned InBufLatency = FftWords + 3;
  localparam int unsigned ReorderLatency = FftWords + 2;
  localparam int unsigned PadDelay =
      FftLatency - 2 - InBufLatency - pipeline_latency() - ReorderLatency;

  // input port
  logic                        in_valid_q;
  logic                        in_first_q;
  frame_ctl_t                  in_ctl_q;
  fft_meta_t                   in_meta_q;
  fft_word_t                   in_data_q;
  word_index_t                 in_count_q;
  frame_id_t                   next_id_q;
  frame_ctl_t                  in_ctl;

  // frame records by id
  fft_meta_t    [FrameIds-1:0] meta_q;
  shift_count_t [FrameIds-1:0] shift_count_q;
  fft_exp_t     [FrameIds-1:0] exp_q;
  logic         [FrameIds-1:0] sat_q;

  // input buffer and pad
  logic                        buf_valid;
  logic                        buf_first;
  word_index_t                 buf_index;
  frame_ctl_t                  buf_ctl;
  norm_t                       buf_norm;
  fft_word_t                   buf_data;

  // stage chain, entry 0 is the pad line
  logic         [ FftStages:0] stage_valid;
  logic         [ FftStages:0] stage_first;
  word_index_t  [ FftStages:0] stage_index;
  frame_ctl_t   [ FftStages:0] stage_ctl;
  fft_word_t    [ FftStages:0] stage_data;
  logic         [ FftStages:1] stage_sat;
  logic         [ FftStages:1] sat_hit_q;
  frame_id_t    [ FftStages:1] sat_id_q;

  // reorder buffer and output
  logic                        ord_valid;
  logic                        ord_first;
  frame_ctl_t                  ord_ctl;
  fft_word_t                   ord_data;
  logic                        out_valid_q;
  logic                        out_first_q;
  fft_meta_t                   out_meta_q;
  fft_exp_t                    out_exp_q;
  logic                        out_sat_q;
  fft_word_t                   out_data_q;
  logic                        unused_ord;

  // schedule and id sampled with word 0
  assign in_ctl.id      = next_id_q;
  assign in_ctl.inverse = in_meta_i.inverse;
  assign in_ctl.shift   = in_meta_i.inverse ? sched_inv_i : sched_fwd_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_ctl_q   <= '0;
      in_meta_q  <= '0;
      in_count_q <= '0;
      next_id_q  <= '0;
    end else begin
      in_valid_q <= in_valid_i;
      in_first_q <= in_valid_i && (in_count_q == '0);
      if (in_valid_i) begin
        in_count_q <= in_count_q + word_index_t'(1);
      end
      if (in_valid_i && (in_count_q == '0)) begin
        in_ctl_q  <= in_ctl;
        in_meta_q <= in_meta_i;
        next_id_q <= next_id_q + frame_id_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= in_data_i;
  end

  // frame records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q        <= '0;
      shift_count_q <= '0;
      exp_q         <= '0;
      sat_q         <= '0;
    end else begin
      if (in_first_q) begin
        meta_q[in_ctl_q.id]        <= in_meta_q;
        shift_count_q[in_ctl_q.id] <= shift_count_t'($countones(in_ctl_q.shift));
      end
      if (buf_first) begin
        exp_q[buf_ctl.id] <= fft_exp_t'(shift_count_q[buf_ctl.id]) - fft_exp_t'(buf_norm);
      end
      for (int id = 0; id < FrameIds; id++) begin
        for (int s = 1; s <= FftStages; s++) begin
          if (sat_hit_q[s] && (sat_id_q[s] == frame_id_t'(id))) begin
            sat_q[id] <= 1'b1;
          end
        end
        if (in_first_q && (in_ctl_q.id == frame_id_t'(id))) begin
          sat_q[id] <= 1'b0;
        end
      end
    end
  end

  hwk_fft_inbuf u_inbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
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
  hwk_fft_delay #(
      .Width($bits(fft_word_t)),
      .Delay(PadDelay)
  ) u_pad (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(buf_data),
      .data_o(stage_data[0])
  );

  hwk_fft_frame_delay #(
      .Delay(PadDelay)
  ) u_pad_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(buf_first),
      .ctl_i  (buf_ctl),
      .valid_o(stage_valid[0]),
      .first_o(stage_first[0]),
      .index_o(stage_index[0]),
      .ctl_o  (stage_ctl[0])
  );

  // stages
  for (genvar s = 1; s <= FftStages; s++) begin : g_stage
    if (s == FftStages - 1) begin : g_c8
      hwk_fft_stage_c8 #(
          .Stage(s)
      ) u_stage (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (stage_valid[s-1]),
          .in_first_i (stage_first[s-1]),
          .in_index_i (stage_index[s-1]),
          .in_ctl_i   (stage_ctl[s-1]),
          .in_data_i  (stage_data[s-1]),
          .out_valid_o(stage_valid[s]),
          .out_first_o(stage_first[s]),
          .out_index_o(stage_index[s]),
          .out_ctl_o  (stage_ctl[s]),
          .out_data_o (stage_data[s]),
          .out_sat_o  (stage_sat[s])
      );
    end else if (s % 2 == 0) begin : g_even
      hwk_fft_stage_even #(
          .Stage(s),
          .Delay(stage_delay(s))
      ) u_stage (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (stage_valid[s-1]),
          .in_first_i (stage_first[s-1]),
          .in_index_i (stage_index[s-1]),
          .in_ctl_i   (stage_ctl[s-1]),
          .in_data_i  (stage_data[s-1]),
          .out_valid_o(stage_valid[s]),
          .out_first_o(stage_first[s]),
          .out_index_o(stage_index[s]),
          .out_ctl_o  (stage_ctl[s]),
          .out_data_o (stage_data[s]),
          .out_sat_o  (stage_sat[s])
      );
    end else begin : g_odd
      hwk_fft_stage_odd #(
          .Stage(s),
          .Delay(stage_delay(s))
      ) u_stage (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (stage_valid[s-1]),
          .in_first_i (stage_first[s-1]),
          .in_index_i (stage_index[s-1]),
          .in_ctl_i   (stage_ctl[s-1]),
          .in_data_i  (stage_data[s-1]),
          .out_valid_o(stage_valid[s]),
          .out_first_o(stage_first[s]),
          .out_index_o(stage_index[s]),
          .out_ctl_o  (stage_ctl[s]),
          .out_data_o (stage_data[s]),
          .out_sat_o  (stage_sat[s])
      );
    end
  end

  // saturation by frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_hit_q <= '0;
      sat_id_q  <= '0;
    end else begin
      for (int s = 1; s <= FftStages; s++) begin
        sat_hit_q[s] <= stage_valid[s] && stage_sat[s];
        sat_id_q[s]  <= stage_ctl[s].id;
      end
    end
  end

  hwk_fft_reorder u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage_valid[FftStages]),
      .in_first_i (stage_first[FftStages]),
      .in_index_i (stage_index[FftStages]),
      .in_ctl_i   (stage_ctl[FftStages]),
      .in_data_i  (stage_data[FftStages]),
      .out_valid_o(ord_valid),
      .out_first_o(ord_first),
      .out_ctl_o  (ord_ctl),
      .out_data_o (ord_data)
  );

  assign unused_ord = ^{ord_ctl.inverse, ord_ctl.shift};

  // output, frame fields held for the whole frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_meta_q  <= '0;
      out_exp_q   <= '0;
      out_sat_q   <= 1'b0;
    end else begin
      out_valid_q <= ord_valid;
      out_first_q <= ord_first;
      if (ord_first) begin
        out_meta_q <= meta_q[ord_ctl.id];
        out_exp_q  <= exp_q[ord_ctl.id];
        out_sat_q  <= sat_q[ord_ctl.id];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q <= ord_data;
  end

  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q;
  assign out_meta_o  = out_meta_q;
  assign out_exp_o   = out_exp_q;
  assign out_sat_o   = out_sat_q;
  assign out_data_o  = out_data_q;

  // a started frame must continue on every cycle until its last word
  `HWK_ASSERT(input_contract_a, (in_count_q != '0) |-> in_valid_i, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)
  `HWK_ASSERT(out_known_a, out_valid_o |-> !$isunknown({out_first_o, out_meta_o, out_exp_o,
                                                        out_sat_o, out_data_o}), clk_i, rst_ni)
  `HWK_ASSERT(buf_first_a, buf_first |-> buf_valid && (buf_index == '0), clk_i, rst_ni)
  `HWK_ASSERT(out_first_valid_a, out_first_o |-> out_valid_o, clk_i, rst_ni)
endmodule
