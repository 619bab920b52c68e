`include "hwk_assert.svh"

module hwk_fft_output
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    localparam int unsigned FirstStage  = 2 * (FftPairs - 1) + 1,
    localparam int unsigned OwnStages   = FftStages - FirstStage + 1,
    localparam int unsigned EarlyStages = FirstStage - 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           in_valid_i,
    input  logic                           in_first_i,
    input  word_index_t                    in_index_i,
    input  frame_ctl_t                     in_ctl_i,
    input  fft_word_t                      in_data_i,
    input  meta_record_t                   meta_record_i,
    input  exp_record_t                    exp_record_i,
    input  sat_report_t  [EarlyStages-1:0] sat_i,
    output logic                           out_valid_o,
    output logic                           out_first_o,
    output fft_meta_t                      out_meta_o,
    output fft_exp_t                       out_exp_o,
    output logic                           out_sat_o,
    output fft_word_t                      out_data_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // stage chain, entry 0 is the input
  logic          [ OwnStages:0] stage_valid;
  logic          [ OwnStages:0] stage_first;
  word_index_t   [ OwnStages:0] stage_index;
  frame_ctl_t    [ OwnStages:0] stage_ctl;
  guard_word_t                  mid_data;
  quarter_word_t                c8_data;
  fft_word_t                    last_data;
  logic          [ OwnStages:1] stage_sat;
  sat_report_t   [ OwnStages:1] own_sat_q;
  sat_report_t   [ FftStages:1] sat_all;

  // frame records by id
  fft_meta_t     [FrameIds-1:0] meta_q;
  fft_exp_t      [FrameIds-1:0] exp_q;
  logic          [FrameIds-1:0] sat_q;

  // reorder buffer and output
  logic                         ord_valid;
  logic                         ord_first;
  frame_ctl_t                   ord_ctl;
  fft_word_t                    ord_data;
  logic                         out_valid_q;
  logic                         out_first_q;
  fft_meta_t                    out_meta_q;
  fft_exp_t                     out_exp_q;
  logic                         out_sat_q;
  fft_word_t                    out_data_q;
  logic                         unused_ord;

  // input register, so that the ports reach flops within their budget
  logic                         in_valid_q;
  logic                         in_first_q;
  word_index_t                  in_index_q;
  frame_ctl_t                   in_ctl_q;
  fft_word_t                    in_data_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_index_q <= '0;
      in_ctl_q   <= '0;
    end else begin
      in_valid_q <= in_valid_i;
      in_first_q <= in_first_i;
      in_index_q <= in_index_i;
      in_ctl_q   <= in_ctl_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= in_data_i;
  end

  // The records and the early stages' clipping reports are registered too. Each
  // is used hundreds of cycles after it arrives, so the cycle does not matter.
  meta_record_t                   meta_record_q;
  exp_record_t                    exp_record_q;
  sat_report_t  [EarlyStages-1:0] sat_in_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      meta_record_q <= '0;
      exp_record_q  <= '0;
      sat_in_q      <= '0;
    end else begin
      meta_record_q <= meta_record_i;
      exp_record_q  <= exp_record_i;
      sat_in_q      <= sat_i;
    end
  end

  assign stage_valid[0] = in_valid_q;
  assign stage_first[0] = in_first_q;
  assign stage_index[0] = in_index_q;
  assign stage_ctl[0]   = in_ctl_q;

  hwk_fft_stage_odd #(
      .Stage(FirstStage),
      .Delay(stage_delay(FirstStage))
  ) u_odd (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (stage_valid[0]),
      .in_first_i (stage_first[0]),
      .in_index_i (stage_index[0]),
      .in_ctl_i   (stage_ctl[0]),
      .in_data_i  (in_data_q),
      .out_valid_o(stage_valid[1]),
      .out_first_o(stage_first[1]),
      .out_index_o(stage_index[1]),
      .out_ctl_o  (stage_ctl[1]),
      .out_data_o (mid_data),
      .out_sat_o  (stage_sat[1])
  );

  hwk_fft_stage_c8 #(
      .Stage(FirstStage + 1)
  ) u_c8 (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (stage_valid[1]),
      .in_first_i (stage_first[1]),
      .in_index_i (stage_index[1]),
      .in_ctl_i   (stage_ctl[1]),
      .in_data_i  (mid_data),
      .out_valid_o(stage_valid[2]),
      .out_first_o(stage_first[2]),
      .out_index_o(stage_index[2]),
      .out_ctl_o  (stage_ctl[2]),
      .out_data_o (c8_data),
      .out_sat_o  (stage_sat[2])
  );

  hwk_fft_stage_last #(
      .Stage(FftStages)
  ) u_last (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (stage_valid[2]),
      .in_first_i (stage_first[2]),
      .in_index_i (stage_index[2]),
      .in_ctl_i   (stage_ctl[2]),
      .in_data_i  (c8_data),
      .out_valid_o(stage_valid[3]),
      .out_first_o(stage_first[3]),
      .out_index_o(stage_index[3]),
      .out_ctl_o  (stage_ctl[3]),
      .out_data_o (last_data),
      .out_sat_o  (stage_sat[3])
  );

  // saturation by frame
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      own_sat_q <= '0;
    end else begin
      for (int s = 1; s <= OwnStages; s++) begin
        own_sat_q[s].hit <= stage_valid[s] && stage_sat[s];
        own_sat_q[s].id  <= stage_ctl[s].id;
      end
    end
  end

  assign sat_all = {own_sat_q, sat_in_q};

  // frame records
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
      exp_q  <= '0;
      sat_q  <= '0;
    end else begin
      if (meta_record_q.valid) begin
        meta_q[meta_record_q.id] <= meta_record_q.meta;
      end
      if (exp_record_q.valid) begin
        exp_q[exp_record_q.id] <= exp_record_q.exponent;
      end
      for (int id = 0; id < FrameIds; id++) begin
        for (int s = 1; s <= FftStages; s++) begin
          if (sat_all[s].hit && (sat_all[s].id == frame_id_t'(id))) begin
            sat_q[id] <= 1'b1;
          end
        end
        if (meta_record_q.valid && (meta_record_q.id == frame_id_t'(id))) begin
          sat_q[id] <= 1'b0;
        end
      end
    end
  end

  hwk_fft_reorder u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (stage_valid[OwnStages]),
      .in_first_i (stage_first[OwnStages]),
      .in_index_i (stage_index[OwnStages]),
      .in_ctl_i   (stage_ctl[OwnStages]),
      .in_data_i  (last_data),
      .out_valid_o(ord_valid),
      .out_first_o(ord_first),
      .out_ctl_o  (ord_ctl),
      .out_data_o (ord_data)
  );

  assign unused_ord = ^{ord_ctl.inverse, ord_ctl.shift};

  // output, frame fields held for the whole frame
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  `HWK_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)
  `HWK_ASSERT(out_known_a, out_valid_o |-> !$isunknown({out_first_o, out_meta_o, out_exp_o,
                                                        out_sat_o, out_data_o}), clk_i, rst_ni)
  `HWK_ASSERT(out_first_valid_a, out_first_o |-> out_valid_o, clk_i, rst_ni)

  if (OwnStages != 3) begin : g_bad_stages
    $error("hwk_fft_output: expects stages %0d to %0d", FirstStage, FftStages);
  end

endmodule
