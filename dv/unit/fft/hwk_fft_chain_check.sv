`include "hwk_assert.svh"

module hwk_fft_chain_check
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input fft_sched_t                       sched_fwd_i,
    input fft_sched_t                       sched_inv_i,
    input logic                             in_valid_i,
    input fft_meta_t                        in_meta_i,
    input fft_word_t                        in_data_i,
    input logic                             out_valid_o,
    input logic                             out_first_o,
    input fft_meta_t                        out_meta_o,
    input fft_exp_t                         out_exp_o,
    input logic                             out_sat_o,
    input logic         [FftPairs-1:0]      link_valid,
    input logic         [FftPairs-1:0]      link_first,
    input word_index_t  [FftPairs-1:0]      link_index,
    input frame_ctl_t   [FftPairs-1:0]      link_ctl,
    input meta_record_t                     meta_record,
    input exp_record_t                      exp_record,
    input sat_report_t  [FftPairs-2:0][1:0] pair_sat,
    input logic         [FftPairs-2:0]      odd_sat,
    input logic         [FftPairs-2:0][1:0] bfly_sat,
    input logic         [FftPairs-2:0][3:0] lane_sat,
    input logic         [         3:1]      stage_sat
);

  localparam int unsigned Pairs = FftPairs - 1;
  localparam int unsigned Links = FftPairs;
  localparam int unsigned OwnStages = 3;
  localparam int unsigned Frames = 5;
  localparam int unsigned CountW = FrameIdW + 1;
  localparam int unsigned SinceW = 12;
  localparam logic [SinceW-1:0] SinceMax = '1;

  // even stage pipeline, as in hwk_fft_stage_even
  localparam int unsigned ProductLatency = 10;

  typedef logic [CountW-1:0] count_t;

  // cycles after word 0 at the engine's port
  localparam int unsigned InFirst = 1;
  localparam int unsigned BufOut = InFirst + InBufLatency;
  localparam int unsigned ExpOut = BufOut + 1;

  function automatic int unsigned link_at(int unsigned link);
    int unsigned at;
    at = BufOut + PadDelay;
    for (int unsigned j = 0; j < link; j++) begin
      at += 1 + stage_latency(2 * j + 1) + stage_latency(2 * j + 2);
    end
    return at;
  endfunction

  function automatic int unsigned mid_at(int unsigned pair);
    return link_at(pair) + 1 + stage_latency(2 * pair + 1);
  endfunction

  function automatic int unsigned pair_at(int unsigned pair);
    return mid_at(pair) + stage_delay(2 * pair + 2);
  endfunction

  function automatic int unsigned late_at(int unsigned pair);
    return pair_at(pair) + stage_delay(2 * pair + 2);
  endfunction

  function automatic int unsigned early_at(int unsigned pair);
    return pair_at(pair) + ProductLatency;
  endfunction

  localparam int unsigned PartIn = link_at(Pairs);
  localparam int unsigned OddOut = PartIn + 1 + stage_latency(FftStages - 2);
  localparam int unsigned C8Out = OddOut + stage_latency(FftStages - 1);
  localparam int unsigned LastOut = C8Out + stage_latency(FftStages);
  localparam int unsigned StageOut[OwnStages] = '{OddOut, C8Out, LastOut};

  function automatic logic [SinceW-1:0] older(logic [SinceW-1:0] since);
    return (since == SinceMax) ? since : since + 1'b1;
  endfunction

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

  // the parts leave reset one cycle after the port
  logic rst_n;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  // frames of 512 words at the port, numbered from reset
  word_index_t word_q;
  logic        in_first;
  logic        in_last;
  count_t      in_count_q;
  frame_ctl_t  in_ctl;

  assign in_first = in_valid_i && (word_q == '0);
  assign in_last = in_valid_i && (word_q == word_index_t'(FftWords - 1));
  assign in_ctl = '{
          id: in_count_q[FrameIdW-1:0],
          inverse: in_meta_i.inverse,
          shift: in_meta_i.inverse ? sched_inv_i : sched_fwd_i
      };

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      word_q     <= '0;
      in_count_q <= '0;
    end else begin
      if (in_valid_i) begin
        word_q <= word_q + 1'b1;
      end
      in_count_q <= in_count_q + count_t'(in_first);
    end
  end

  // normalization of the frame at the port
  norm_t word_norm;
  norm_t run_norm;
  norm_t acc_norm_q;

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

  assign run_norm = (!in_first && (acc_norm_q < word_norm)) ? acc_norm_q : word_norm;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      acc_norm_q <= '0;
    end else if (in_valid_i) begin
      acc_norm_q <= run_norm;
    end
  end

  // the newest five frames, each with the cycles since its word 0 at the port
  logic       [Frames-1:0]             frame_q;
  logic       [Frames-1:0][SinceW-1:0] since_q;
  frame_ctl_t [Frames-1:0]             ctl_q;
  fft_meta_t  [Frames-1:0]             meta_q;
  norm_t      [Frames-1:0]             norm_q;
  logic       [Frames-1:0][ Pairs-1:0] credit_q;
  logic       [Frames-1:0][ Pairs-1:0] report_q;
  logic       [Frames-1:0]             own_q;
  logic       [Frames-1:0][ Pairs-1:0] credit;
  logic       [Frames-1:0][ Pairs-1:0] report;
  logic       [Frames-1:0]             own;
  fft_exp_t   [Frames-1:0]             exponent;

  function automatic logic placed(int f, int unsigned low, int unsigned high);
    return frame_q[f] && (32'(since_q[f]) >= low) && (32'(since_q[f]) <= high);
  endfunction

  function automatic logic span(int unsigned low, int unsigned high);
    logic any;
    any = 1'b0;
    for (int f = 0; f < Frames; f++) begin
      any = any || placed(f, low, high);
    end
    return any;
  endfunction

  // a report names a frame whose words passed the reporting register from start on
  function automatic logic owner(int unsigned start, frame_id_t id);
    logic found;
    found = 1'b0;
    for (int f = 0; f < Frames; f++) begin
      if (placed(f, start, start + FftWords - 1) && (ctl_q[f].id == id)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Clipping is credited where it arises, to the frame that the stage latencies place there,
  // and the pairs' reports are collected by id until the frame leaves.
  always_comb begin
    for (int f = 0; f < Frames; f++) begin
      exponent[f] = fft_exp_t'($countones(ctl_q[f].shift)) - fft_exp_t'(norm_q[f]);
      for (int j = 0; j < Pairs; j++) begin
        credit[f][j] = (odd_sat[j] && placed(f, mid_at(j), mid_at(j) + FftWords - 1)) ||
            (bfly_sat[j][0] && placed(f, pair_at(j) + 1, pair_at(j) + FftWords)) ||
            (bfly_sat[j][1] && placed(f, late_at(j) + 1, late_at(j) + FftWords)) ||
            ((|lane_sat[j][1:0]) && placed(f, early_at(j), early_at(j) + FftWords - 1)) ||
            ((|lane_sat[j][3:2]) && placed(f, link_at(j + 1), link_at(j + 1) + FftWords - 1));
        report[f][j] = placed(f, InFirst, FftLatency) &&
            ((pair_sat[j][0].hit && (pair_sat[j][0].id == ctl_q[f].id)) ||
             (pair_sat[j][1].hit && (pair_sat[j][1].id == ctl_q[f].id)));
      end
      own[f] = 1'b0;
      for (int s = 0; s < OwnStages; s++) begin
        if (stage_sat[s+1] && placed(f, StageOut[s], StageOut[s] + FftWords - 1)) begin
          own[f] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_q  <= '0;
      since_q  <= '0;
      ctl_q    <= '0;
      meta_q   <= '0;
      norm_q   <= '0;
      credit_q <= '0;
      report_q <= '0;
      own_q    <= '0;
    end else begin
      for (int f = 0; f < Frames; f++) begin
        since_q[f]  <= older(since_q[f]);
        credit_q[f] <= credit_q[f] | credit[f];
        report_q[f] <= report_q[f] | report[f];
        own_q[f]    <= own_q[f] || own[f];
      end
      if (in_last) begin
        norm_q[0] <= run_norm;
      end
      if (in_first) begin
        frame_q  <= {frame_q[Frames-2:0], 1'b1};
        ctl_q    <= {ctl_q[Frames-2:0], in_ctl};
        meta_q   <= {meta_q[Frames-2:0], in_meta_i};
        norm_q   <= {norm_q[Frames-2:0], norm_t'(0)};
        since_q[0]  <= SinceW'(1);
        credit_q[0] <= '0;
        report_q[0] <= '0;
        own_q[0]    <= 1'b0;
        for (int f = 1; f < Frames; f++) begin
          since_q[f]  <= older(since_q[f-1]);
          credit_q[f] <= credit_q[f-1] | credit[f-1];
          report_q[f] <= report_q[f-1] | report[f-1];
          own_q[f]    <= own_q[f-1] || own[f-1];
        end
      end
    end
  end

  // links, records and reports, against the frames at the port
  logic [Links-1:0] link_holds;
  logic             record_holds;
  logic [Pairs-1:0] report_holds;
  logic [Pairs-1:0] report_done;
  logic             out_holds;

  always_comb begin
    int unsigned start;
    for (int j = 0; j < Links; j++) begin
      start = link_at(j);
      link_holds[j] = (link_valid[j] == span(start, start + FftWords - 1)) &&
          (link_first[j] == span(start, start));
      for (int f = 0; f < Frames; f++) begin
        if (placed(f, start, start + FftWords - 1)) begin
          if ((32'(link_index[j]) != 32'(since_q[f]) - start) || (link_ctl[j] != ctl_q[f])) begin
            link_holds[j] = 1'b0;
          end
        end
      end
    end

    record_holds = (meta_record.valid == span(InFirst, InFirst)) &&
        (exp_record.valid == span(ExpOut, ExpOut));
    for (int f = 0; f < Frames; f++) begin
      if (placed(f, InFirst, InFirst)) begin
        if ((meta_record.id != ctl_q[f].id) || (meta_record.meta != meta_q[f])) begin
          record_holds = 1'b0;
        end
      end
      if (placed(f, ExpOut, ExpOut)) begin
        if ((exp_record.id != ctl_q[f].id) || (exp_record.exponent != exponent[f])) begin
          record_holds = 1'b0;
        end
      end
    end

    for (int j = 0; j < Pairs; j++) begin
      report_holds[j] = (!pair_sat[j][0].hit || owner(mid_at(j) + 1, pair_sat[j][0].id)) &&
          (!pair_sat[j][1].hit || owner(link_at(j + 1) + 1, pair_sat[j][1].id));
      report_done[j] = 1'b1;
      for (int f = 0; f < Frames; f++) begin
        if (placed(f, link_at(j + 1) + FftWords + 1, FftLatency)) begin
          if (credit_q[f][j] != report_q[f][j]) begin
            report_done[j] = 1'b0;
          end
        end
      end
    end

    out_holds = (out_first_o == span(FftLatency, FftLatency)) &&
        (out_valid_o == span(FftLatency, FftLatency + FftWords - 1));
    for (int f = 0; f < Frames; f++) begin
      if (placed(f, FftLatency, FftLatency)) begin
        if ((out_meta_o != meta_q[f]) || (out_exp_o != exponent[f]) ||
            (out_sat_o != ((|report_q[f]) || own_q[f]))) begin
          out_holds = 1'b0;
        end
      end
    end
  end

  // input contract: the words of a frame in consecutive cycles, none before the parts leave reset
  `HWK_ASSERT(chain_in_reset_a, rst_n || !in_valid_i, clk_i, rst_ni)
  `HWK_ASSERT(chain_in_frame_a, (word_q == '0) || in_valid_i, clk_i, rst_n)

  // each part passes every frame on at its own time with its id, direction and schedule
  for (genvar j = 0; j < Links; j++) begin : g_link
    `HWK_ASSERT(chain_link_a, link_holds[j], clk_i, rst_n)
  end

  `HWK_ASSERT(chain_record_a, record_holds, clk_i, rst_n)

  // every clipping report names a frame in the pair, and a pair has reported all of a frame's
  // clipping once its last word has left
  for (genvar j = 0; j < Pairs; j++) begin : g_pair
    `HWK_ASSERT(chain_report_a, report_holds[j], clk_i, rst_n)
    `HWK_ASSERT(chain_report_done_a, report_done[j], clk_i, rst_n)
  end

  // every frame leaves 2048 cycles after its word 0 entered, with its direction, tag, exponent
  // and the OR of its stages' clipping
  `HWK_ASSERT(chain_out_a, out_holds, clk_i, rst_n)

endmodule

bind hwk_fft_top hwk_fft_chain_check u_chain_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .sched_fwd_i(sched_fwd_i),
    .sched_inv_i(sched_inv_i),
    .in_valid_i(in_valid_i),
    .in_meta_i(in_meta_i),
    .in_data_i(in_data_i),
    .out_valid_o(out_valid_o),
    .out_first_o(out_first_o),
    .out_meta_o(out_meta_o),
    .out_exp_o(out_exp_o),
    .out_sat_o(out_sat_o),
    .link_valid({link_valid[4], link_valid[3], link_valid[2], link_valid[1], link_valid[0]}),
    .link_first({link_first[4], link_first[3], link_first[2], link_first[1], link_first[0]}),
    .link_index({link_index[4], link_index[3], link_index[2], link_index[1], link_index[0]}),
    .link_ctl({link_ctl[4], link_ctl[3], link_ctl[2], link_ctl[1], link_ctl[0]}),
    .meta_record(meta_record),
    .exp_record(exp_record),
    .pair_sat(pair_sat),
    .odd_sat({
      u_pair3.u_pair.u_odd.out_sat_o,
      u_pair2.u_pair.u_odd.out_sat_o,
      u_pair1.u_pair.u_odd.out_sat_o,
      u_pair0.u_pair.u_odd.out_sat_o
    }),
    .bfly_sat({
      u_pair3.u_pair.u_even.bfly_sat,
      u_pair2.u_pair.u_even.bfly_sat,
      u_pair1.u_pair.u_even.bfly_sat,
      u_pair0.u_pair.u_even.bfly_sat
    }),
    .lane_sat({
      u_pair3.u_pair.u_even.lane_sat,
      u_pair2.u_pair.u_even.lane_sat,
      u_pair1.u_pair.u_even.lane_sat,
      u_pair0.u_pair.u_even.lane_sat
    }),
    .stage_sat(u_output.stage_sat)
);
