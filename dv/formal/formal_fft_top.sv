// A part's results are asserted in its own task and assumed in the task of the part it feeds.
`ifdef PROVE_INPUT
`define INPUT_CHECK assert
`elsif ASSUME_INPUT
`define INPUT_CHECK assume
`endif
`ifdef PROVE_PAIR0
`define PAIR0_CHECK assert
`elsif ASSUME_PAIR0
`define PAIR0_CHECK assume
`endif
`ifdef PROVE_PAIR1
`define PAIR1_CHECK assert
`elsif ASSUME_PAIR1
`define PAIR1_CHECK assume
`endif
`ifdef PROVE_PAIR2
`define PAIR2_CHECK assert
`elsif ASSUME_PAIR2
`define PAIR2_CHECK assume
`endif
`ifdef PROVE_PAIR3
`define PAIR3_CHECK assert
`elsif ASSUME_PAIR3
`define PAIR3_CHECK assume
`endif

// one frame delay line, started when a frame is start cycles past the engine's port
`define LINE_HOLDS(path, start, delay) \
  for (int f = 0; f < Frames; f++) begin \
    if (placed(f, (start) + 1, (start) + (delay) - 1)) begin \
      assert (32'(path.g_count.count_q) == (start) + (delay) - 32'(since_q[f])); \
      assert (path.g_count.pending_ctl_q == ctl_q[f]); \
    end \
    if (placed(f, (start) + (delay), (start) + (delay) + FftWords - 1)) begin \
      assert (32'(path.index_q) == 32'(since_q[f]) - (start) - (delay)); \
      assert (path.ctl_q == ctl_q[f]); \
    end \
  end \
  assert (path.g_count.pending_q == span((start) + 1, (start) + (delay) - 1)); \
  assert (path.valid_q == span((start) + (delay), (start) + (delay) + FftWords - 1)); \
  assert (path.first_q == span((start) + (delay), (start) + (delay))); \
  assert (path.valid_q || (path.index_q == '0));

// the frame on link j, as the part before it sends it
`define LINK_HOLDS(check, j) \
  check (dut.link_valid[j] == span(link_at(j), link_at(j) + FftWords - 1)); \
  check (dut.link_first[j] == span(link_at(j), link_at(j))); \
  for (int f = 0; f < Frames; f++) begin \
    if (placed(f, link_at(j), link_at(j) + FftWords - 1)) begin \
      check (32'(dut.link_index[j]) == 32'(since_q[f]) - link_at(j)); \
      check (dut.link_ctl[j] == ctl_q[f]); \
    end \
  end

// the clipping reports of pair j name a frame at the reporting stage's output a cycle earlier
`define REPORT_HOLDS(check, j) \
  check (!dut.pair_sat[j][0].hit || owner(mid_at(j) + 1, dut.pair_sat[j][0].id)); \
  check (!dut.pair_sat[j][1].hit || owner(link_at(j + 1) + 1, dut.pair_sat[j][1].id));

// the control of pair j
`define PAIR_HOLDS(pair, j) \
  assert (pair.in_first_q == span(link_at(j) + 1, link_at(j) + 1)); \
  for (int f = 0; f < Frames; f++) begin \
    if (placed(f, link_at(j) + 1, link_at(j) + 1)) begin \
      assert (pair.in_ctl_q == ctl_q[f]); \
    end \
  end \
  `LINE_HOLDS(pair.u_odd.u_out_frame, link_at(j) + 1, stage_latency(2 * j + 1)) \
  `LINE_HOLDS(pair.u_even.u_pair_frame, mid_at(j), stage_delay(2 * j + 2)) \
  `LINE_HOLDS(pair.u_even.u_late_frame, pair_at(j), stage_delay(2 * j + 2)) \
  `LINE_HOLDS(pair.u_even.u_early_frame, pair_at(j), ProductLatency) \
  `LINE_HOLDS(pair.u_even.u_out_frame, late_at(j), ProductLatency)

// Clipping of the chosen frame in pair j, at its sources: the odd stage's flag, the even
// stage's two butterflies and its twiddled lanes. The even stage still holds the butterfly flags
// in its alignment line and the early lanes' flags by id until the frame's last word.
`define PAIR_WATCH(pair, j) \
  pair_credit[j] = (pair.u_odd.out_sat_o && watch_in(mid_at(j), mid_at(j) + FftWords - 1)) \
      || (pair.u_even.bfly_sat[0] && watch_in(pair_at(j) + 1, pair_at(j) + FftWords)) \
      || (pair.u_even.bfly_sat[1] && watch_in(late_at(j) + 1, late_at(j) + FftWords)) \
      || ((|pair.u_even.lane_sat[1:0]) && watch_in(early_at(j), early_at(j) + FftWords - 1)) \
      || ((|pair.u_even.lane_sat[3:2]) && watch_in(link_at(j + 1), link_at(j + 1) + FftWords - 1)); \
  pair_hold[j] = pair.u_even.early_sat_q[watch_id] \
      && watch_in(early_at(j) + 1, link_at(j + 1) + FftWords - 1); \
  for (int i = 0; i < SatLine; i++) begin \
    if (pair.u_even.bfly_sat_q[0][i] \
        && watch_in(pair_at(j) + 2 + i, pair_at(j) + FftWords + 1 + i)) begin \
      pair_hold[j] = 1'b1; \
    end \
    if (pair.u_even.bfly_sat_q[1][i] \
        && watch_in(late_at(j) + 2 + i, late_at(j) + FftWords + 1 + i)) begin \
      pair_hold[j] = 1'b1; \
    end \
  end

module formal_fft_top
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input fft_sched_t sched_fwd_i,
    input fft_sched_t sched_inv_i,
    input logic       in_valid_i,
    input fft_meta_t  in_meta_i,
    input fft_word_t  in_data_i,
    input logic       watch_i
);

  localparam int unsigned Pairs = FftPairs - 1;
  localparam int unsigned OwnStages = 3;
  localparam int unsigned EarlyStages = 2 * Pairs;
  localparam int unsigned Frames = 5;
  localparam int unsigned CountW = FrameIdW + 1;
  localparam int unsigned SinceW = 12;
  localparam logic [SinceW-1:0] SinceMax = '1;

  // even stage pipeline, as in hwk_fft_stage_even
  localparam int unsigned ProductLatency = 10;
  localparam int unsigned SatLine = 9;

  typedef logic [CountW-1:0] count_t;

  // cycles after word 0 at the engine's port
  localparam int unsigned InFirst = 1;
  localparam int unsigned MetaIn = InFirst + 1;
  localparam int unsigned BufRead = InFirst + FftWords;
  localparam int unsigned BufOut = InFirst + InBufLatency;
  localparam int unsigned ExpOut = BufOut + 1;
  localparam int unsigned ExpIn = ExpOut + 1;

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
  localparam int unsigned ReadStart = LastOut + FftWords;
  localparam int unsigned ReorderOut = LastOut + ReorderLatency;
  localparam int unsigned StageOut[OwnStages] = '{OddOut, C8Out, LastOut};

  logic      out_valid;
  logic      out_first;
  fft_meta_t out_meta;
  fft_exp_t  out_exp;
  logic      out_sat;
  fft_word_t out_data;

  hwk_fft_top dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sched_fwd_i(sched_fwd_i),
      .sched_inv_i(sched_inv_i),
      .in_valid_i (in_valid_i),
      .in_meta_i  (in_meta_i),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_first_o(out_first),
      .out_meta_o (out_meta),
      .out_exp_o  (out_exp),
      .out_sat_o  (out_sat),
      .out_data_o (out_data)
  );

  logic unused;

  assign unused = ^out_data;

  // every part leaves reset one cycle after the port, through an entry register like this one
  logic rst_q;
  logic rst_n;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_q <= 1'b0;
    end else begin
      rst_q <= 1'b1;
    end
  end

  assign rst_n = rst_q;

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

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

  // frames of 512 words in consecutive cycles at the port
  word_index_t word_q;
  logic        in_first;
  count_t      in_count_q;
  frame_ctl_t  in_ctl;

  assign in_first = in_valid_i && (word_q == '0);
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

  always_comb begin
    assume (started_q || !rst_ni);
    assume (rst_n || !in_valid_i);
    assume ((word_q == '0) || in_valid_i);
  end

  // the newest five frames, each with the cycles since its word 0 at the port
  logic       [Frames-1:0]             frame_q;
  logic       [Frames-1:0][SinceW-1:0] since_q;
  count_t     [Frames-1:0]             number_q;
  frame_ctl_t [Frames-1:0]             ctl_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_q  <= '0;
      since_q  <= '0;
      number_q <= '0;
      ctl_q    <= '0;
    end else if (in_first) begin
      frame_q  <= {frame_q[Frames-2:0], 1'b1};
      number_q <= {number_q[Frames-2:0], in_count_q};
      ctl_q    <= {ctl_q[Frames-2:0], in_ctl};
      for (int f = 0; f < Frames; f++) begin
        since_q[f] <= older(f == 0 ? SinceW'(0) : since_q[f-1]);
      end
    end else begin
      for (int f = 0; f < Frames; f++) begin
        since_q[f] <= older(since_q[f]);
      end
    end
  end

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

  // normalization of the newest frame, from the port data one cycle late
  fft_word_t data_q;
  norm_t     word_norm;
  norm_t     run_norm;
  norm_t     acc_norm_q;
  logic      in_write;
  logic      write_last;

  always_ff @(posedge clk_i) begin
    data_q <= in_data_i;
  end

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

  assign in_write = placed(0, InFirst, BufRead - 1);
  assign write_last = placed(0, BufRead - 1, BufRead - 1);
  assign run_norm = (!placed(
      0, InFirst, InFirst
  ) && (acc_norm_q < word_norm)) ? acc_norm_q : word_norm;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      acc_norm_q <= '0;
    end else if (in_write) begin
      acc_norm_q <= run_norm;
    end
  end

  // one frame chosen by the prover at the port, with what the specification gives it
  logic                    watch_q;
  logic       [SinceW-1:0] watch_since_q;
  count_t                  watch_number_q;
  fft_meta_t               watch_meta_q;
  fft_sched_t              watch_shift_q;
  norm_t                   watch_norm_q;
  frame_id_t               watch_id;
  fft_exp_t                watch_exp;

  function automatic logic watch_in(int unsigned low, int unsigned high);
    return watch_q && (32'(watch_since_q) >= low) && (32'(watch_since_q) <= high);
  endfunction

  assign watch_id  = watch_number_q[FrameIdW-1:0];
  assign watch_exp = fft_exp_t'($countones(watch_shift_q)) - fft_exp_t'(watch_norm_q);

  // clipping of the chosen frame: credited at the sources of each pair and of the output part,
  // and reported by each pair
  logic [Pairs-1:0] pair_credit;
  logic [Pairs-1:0] pair_hold;
  logic [Pairs-1:0] pair_report;
  logic             own_credit;
  logic             own_hold;
  logic [Pairs-1:0] credit_q;
  logic [Pairs-1:0] report_q;
  logic             own_q;

  always_comb begin
    pair_credit = '0;
    pair_hold   = '0;
`ifdef PROVE_PAIR0
    `PAIR_WATCH(dut.u_pair0.u_pair, 0)
`endif
`ifdef PROVE_PAIR1
    `PAIR_WATCH(dut.u_pair1.u_pair, 1)
`endif
`ifdef PROVE_PAIR2
    `PAIR_WATCH(dut.u_pair2.u_pair, 2)
`endif
`ifdef PROVE_PAIR3
    `PAIR_WATCH(dut.u_pair3.u_pair, 3)
`endif
    for (int j = 0; j < Pairs; j++) begin
      pair_report[j] = watch_q && ((dut.pair_sat[j][0].hit && (dut.pair_sat[j][0].id == watch_id))
          || (dut.pair_sat[j][1].hit && (dut.pair_sat[j][1].id == watch_id)));
    end
    own_credit = 1'b0;
    own_hold   = 1'b0;
`ifdef PROVE_OUTPUT
    for (int s = 0; s < OwnStages; s++) begin
      if (dut.u_output.stage_sat[s+1] && watch_in(StageOut[s], StageOut[s] + FftWords - 1)) begin
        own_credit = 1'b1;
      end
      if (dut.u_output.own_sat_q[s+1].hit && (dut.u_output.own_sat_q[s+1].id == watch_id)) begin
        own_hold = 1'b1;
      end
    end
    for (int k = 0; k < EarlyStages; k++) begin
      if (dut.u_output.sat_in_q[k].hit && (dut.u_output.sat_in_q[k].id == watch_id)) begin
        own_hold = 1'b1;
      end
    end
`endif
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      watch_q        <= 1'b0;
      watch_since_q  <= '0;
      watch_number_q <= '0;
      watch_meta_q   <= '0;
      watch_shift_q  <= '0;
      watch_norm_q   <= '0;
      credit_q       <= '0;
      report_q       <= '0;
      own_q          <= 1'b0;
    end else if (!watch_q) begin
      if (in_first && watch_i) begin
        watch_q        <= 1'b1;
        watch_since_q  <= SinceW'(1);
        watch_number_q <= in_count_q;
        watch_meta_q   <= in_meta_i;
        watch_shift_q  <= in_ctl.shift;
        credit_q       <= '0;
        report_q       <= '0;
        own_q          <= 1'b0;
      end
    end else begin
      watch_since_q <= older(watch_since_q);
      if (write_last && (number_q[0] == watch_number_q)) begin
        watch_norm_q <= run_norm;
      end
      credit_q <= credit_q | pair_credit;
      report_q <= report_q | pair_report;
      own_q    <= own_q || own_credit;
      if (32'(watch_since_q) == FftLatency) begin
        watch_q <= 1'b0;
      end
    end
  end

  // the chosen frame is one of the tracked frames
  logic watch_found;

  always_comb begin
    watch_found = 1'b0;
    if (rst_n) begin
      assert (!frame_q[0] || (since_q[0] != '0));
      for (int f = 1; f < Frames; f++) begin
        assert (!frame_q[f] || frame_q[f-1]);
        assert (!frame_q[f] || (since_q[f] == SinceMax)
                || (32'(since_q[f]) >= 32'(since_q[f-1]) + FftWords));
        assert (!frame_q[f] || (number_q[f] + 1'b1 == number_q[f-1]));
      end
      assert (frame_q[0] || (in_count_q == '0));
      assert (!frame_q[0] || (number_q[0] + 1'b1 == in_count_q));
      for (int f = 0; f < Frames; f++) begin
        assert (!frame_q[f] || (ctl_q[f].id == number_q[f][FrameIdW-1:0]));
      end
      assert (frame_q[0] || (word_q == '0));
      assert (!frame_q[0] || (32'(since_q[0]) >= FftWords) || (32'(word_q) == 32'(since_q[0])));
      assert (!frame_q[0] || (32'(since_q[0]) < FftWords) || (word_q == '0));
      if (watch_q) begin
        assert ((watch_since_q != '0) && (32'(watch_since_q) <= FftLatency));
        for (int f = 0; f < Frames; f++) begin
          if (frame_q[f] && (number_q[f] == watch_number_q)) begin
            watch_found = 1'b1;
            assert (since_q[f] == watch_since_q);
            assert (ctl_q[f].shift == watch_shift_q);
            assert (ctl_q[f].inverse == watch_meta_q.inverse);
          end
        end
        assert (watch_found);
      end
    end
  end

`ifdef INPUT_CHECK
  // input part: each frame leaves on link 0 with its id, direction and schedule, and sends its
  // metadata record as word 0 enters and its exponent record once its normalization is known
  always_comb begin
    if (rst_n) begin
      `LINK_HOLDS(`INPUT_CHECK, 0)
      `INPUT_CHECK(dut.meta_record.valid == span(InFirst, InFirst));
      `INPUT_CHECK(dut.exp_record.valid == span(ExpOut, ExpOut));
      for (int f = 0; f < Frames; f++) begin
        if (placed(f, InFirst, InFirst)) begin
          `INPUT_CHECK(dut.meta_record.id == ctl_q[f].id);
        end
        if (placed(f, ExpOut, ExpOut)) begin
          `INPUT_CHECK(dut.exp_record.id == ctl_q[f].id);
        end
      end
      if (watch_in(InFirst, InFirst)) begin
        `INPUT_CHECK(dut.meta_record.meta == watch_meta_q);
      end
      if (watch_in(ExpOut, ExpOut)) begin
        `INPUT_CHECK(dut.exp_record.exponent == watch_exp);
      end
    end
  end
`endif

`ifdef PAIR0_CHECK
  always_comb begin
    if (rst_n) begin
      `LINK_HOLDS(`PAIR0_CHECK, 1)
      `REPORT_HOLDS(`PAIR0_CHECK, 0)
    end
  end
`endif

`ifdef PAIR1_CHECK
  always_comb begin
    if (rst_n) begin
      `LINK_HOLDS(`PAIR1_CHECK, 2)
      `REPORT_HOLDS(`PAIR1_CHECK, 1)
    end
  end
`endif

`ifdef PAIR2_CHECK
  always_comb begin
    if (rst_n) begin
      `LINK_HOLDS(`PAIR2_CHECK, 3)
      `REPORT_HOLDS(`PAIR2_CHECK, 2)
    end
  end
`endif

`ifdef PAIR3_CHECK
  always_comb begin
    if (rst_n) begin
      `LINK_HOLDS(`PAIR3_CHECK, 4)
      `REPORT_HOLDS(`PAIR3_CHECK, 3)
    end
  end
`endif

`ifdef PROVE_INPUT
  // input part, induction helpers
  always_comb begin
    if (rst_n) begin
      assert (dut.u_input.u_rst_entry.rst_no);

      // port register
      assert (dut.u_input.in_valid_q == span(InFirst, FftWords));
      assert (dut.u_input.in_first_q == span(InFirst, InFirst));
      assert (32'(dut.u_input.in_count_q) == (in_write ? 32'(since_q[0]) - InFirst : 0));
      assert (dut.u_input.count_zero_q == (dut.u_input.in_count_q == '0));
      assert (dut.u_input.count_last_q == (dut.u_input.in_count_q == word_index_t'(FftWords - 1)));
      assert (dut.u_input.next_id_q == frame_id_t'(in_count_q[FrameIdW-1:0] - frame_id_t'(span(
          InFirst, InFirst
      ))));
      if (placed(0, InFirst, InFirst)) begin
        assert (dut.u_input.in_ctl_q == ctl_q[0]);
      end
      assert (dut.u_input.in_data_q == data_q);

      // input buffer
      assert (dut.u_input.u_inbuf.write_index_q == dut.u_input.in_count_q);
      if (placed(0, InFirst + 1, BufRead - 1)) begin
        assert (dut.u_input.u_inbuf.write_ctl_q == ctl_q[0]);
        assert (leading_zeros(dut.u_input.u_inbuf.peak_q) == acc_norm_q);
      end
      assert (dut.u_input.u_inbuf.read_start_q == span(BufRead, BufRead));
      if (placed(0, BufRead, BufRead)) begin
        assert (dut.u_input.u_inbuf.read_ctl_q == ctl_q[0]);
      end
      `LINE_HOLDS(dut.u_input.u_inbuf.u_out_frame, BufRead, BufOut - BufRead)

      // pad line
      `LINE_HOLDS(dut.u_input.u_pad_frame, BufOut, PadDelay)

      // chosen frame
      if (watch_in(InFirst, InFirst)) begin
        assert (dut.u_input.in_meta_q == watch_meta_q);
      end
      if (watch_in(BufRead, BufRead + 3)) begin
        assert (dut.u_input.u_inbuf.read_norm_q == watch_norm_q);
      end
      for (int k = 0; k < 3; k++) begin
        if (watch_in(BufRead + 1 + k, BufRead + 4 + k)) begin
          assert (dut.u_input.u_inbuf.norm_line_q[k] == watch_norm_q);
        end
      end
    end
  end
`endif

  // A pair reports every clipping of the chosen frame with the frame's id, and its reports
  // are complete once the frame's last word has left the pair.
`ifdef PROVE_PAIR0
  always_comb begin
    if (rst_n) begin
      assert (dut.u_pair0.u_rst_entry.rst_no);
      `PAIR_HOLDS(dut.u_pair0.u_pair, 0)
      if (watch_q) begin
        assert (credit_q[0] == (report_q[0] || pair_report[0] || pair_hold[0]));
      end
      if (watch_in(link_at(1) + FftWords + 1, FftLatency)) begin
        assert (credit_q[0] == report_q[0]);
      end
    end
  end
`endif

`ifdef PROVE_PAIR1
  always_comb begin
    if (rst_n) begin
      assert (dut.u_pair1.u_rst_entry.rst_no);
      `PAIR_HOLDS(dut.u_pair1.u_pair, 1)
      if (watch_q) begin
        assert (credit_q[1] == (report_q[1] || pair_report[1] || pair_hold[1]));
      end
      if (watch_in(link_at(2) + FftWords + 1, FftLatency)) begin
        assert (credit_q[1] == report_q[1]);
      end
    end
  end
`endif

`ifdef PROVE_PAIR2
  always_comb begin
    if (rst_n) begin
      assert (dut.u_pair2.u_rst_entry.rst_no);
      `PAIR_HOLDS(dut.u_pair2.u_pair, 2)
      if (watch_q) begin
        assert (credit_q[2] == (report_q[2] || pair_report[2] || pair_hold[2]));
      end
      if (watch_in(link_at(3) + FftWords + 1, FftLatency)) begin
        assert (credit_q[2] == report_q[2]);
      end
    end
  end
`endif

`ifdef PROVE_PAIR3
  always_comb begin
    if (rst_n) begin
      assert (dut.u_pair3.u_rst_entry.rst_no);
      `PAIR_HOLDS(dut.u_pair3.u_pair, 3)
      if (watch_q) begin
        assert (credit_q[3] == (report_q[3] || pair_report[3] || pair_hold[3]));
      end
      if (watch_in(link_at(4) + FftWords + 1, FftLatency)) begin
        assert (credit_q[3] == report_q[3]);
      end
    end
  end
`endif

`ifdef PROVE_OUTPUT
  always_comb begin
    if (rst_n) begin
      // every frame leaves once, four frame times after its word 0 entered, and its words
      // follow in consecutive cycles
      assert (out_first == span(FftLatency, FftLatency));
      assert (out_valid == span(FftLatency, FftLatency + FftWords - 1));

      // The chosen frame leaves with its own direction and tag, with the exponent record sent
      // for it, and with its saturation flag set exactly when a pair reported it or one of the
      // part's own stages clipped it.
      if (watch_in(FftLatency, FftLatency)) begin
        assert (out_meta == watch_meta_q);
        assert (out_exp == watch_exp);
        assert (out_sat == ((|report_q) || own_q));
      end
    end
  end

  // output part, induction helpers
  always_comb begin
    if (rst_n) begin
      assert (dut.u_output.u_rst_entry.rst_no);

      // input register, records and reports
      assert (dut.u_output.in_first_q == span(PartIn + 1, PartIn + 1));
      for (int f = 0; f < Frames; f++) begin
        if (placed(f, PartIn + 1, PartIn + 1)) begin
          assert (dut.u_output.in_ctl_q == ctl_q[f]);
        end
      end
      assert (dut.u_output.meta_record_q.valid == span(MetaIn, MetaIn));
      assert (dut.u_output.exp_record_q.valid == span(ExpIn, ExpIn));
      for (int f = 0; f < Frames; f++) begin
        if (placed(f, MetaIn, MetaIn)) begin
          assert (dut.u_output.meta_record_q.id == ctl_q[f].id);
        end
        if (placed(f, ExpIn, ExpIn)) begin
          assert (dut.u_output.exp_record_q.id == ctl_q[f].id);
        end
      end
      for (int j = 0; j < Pairs; j++) begin
        assert (!dut.u_output.sat_in_q[2*j].hit || owner(
            mid_at(j) + 2, dut.u_output.sat_in_q[2*j].id
        ));
        assert (!dut.u_output.sat_in_q[2*j+1].hit || owner(
            link_at(j + 1) + 2, dut.u_output.sat_in_q[2*j+1].id
        ));
      end
      for (int s = 0; s < OwnStages; s++) begin
        assert (!dut.u_output.own_sat_q[s+1].hit ||
                owner(StageOut[s] + 1, dut.u_output.own_sat_q[s+1].id));
      end

      // stages and reorder buffer
      `LINE_HOLDS(dut.u_output.u_odd.u_out_frame, PartIn + 1, OddOut - PartIn - 1)
      `LINE_HOLDS(dut.u_output.u_c8.u_out_frame, OddOut, C8Out - OddOut)
      `LINE_HOLDS(dut.u_output.u_last.u_out_frame, C8Out, LastOut - C8Out)
      for (int f = 0; f < Frames; f++) begin
        if (placed(f, LastOut + 1, ReadStart - 1)) begin
          assert (dut.u_output.u_reorder.write_ctl_q == ctl_q[f]);
        end
        if (placed(f, ReadStart, ReadStart)) begin
          assert (dut.u_output.u_reorder.read_ctl_q == ctl_q[f]);
        end
      end
      assert (dut.u_output.u_reorder.read_start_q == span(ReadStart, ReadStart));
      `LINE_HOLDS(dut.u_output.u_reorder.u_out_frame, ReadStart, ReorderOut - ReadStart)
      assert (dut.u_output.out_first_q == span(ReorderOut + 1, ReorderOut + 1));
      assert (dut.u_output.out_valid_q == span(ReorderOut + 1, ReorderOut + FftWords));

      // chosen frame's records
      if (watch_in(MetaIn, MetaIn)) begin
        assert (dut.u_output.meta_record_q.meta == watch_meta_q);
      end
      if (watch_in(MetaIn + 1, FftLatency - 1)) begin
        assert (dut.u_output.meta_q[watch_id] == watch_meta_q);
      end
      if (watch_in(ExpIn, ExpIn)) begin
        assert (dut.u_output.exp_record_q.exponent == watch_exp);
      end
      if (watch_in(ExpIn + 1, FftLatency - 1)) begin
        assert (dut.u_output.exp_q[watch_id] == watch_exp);
      end
      if (watch_in(InFirst, MetaIn)) begin
        assert (!(|report_q) && !own_q && !own_hold);
      end
      if (watch_in(MetaIn + 1, FftLatency - 1)) begin
        assert (((|report_q) || own_q) == (dut.u_output.sat_q[watch_id] || own_hold));
      end
    end
  end
`endif

endmodule
