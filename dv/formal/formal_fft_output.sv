// one frame delay line of the part, started at since_q == start
`define FRAME_LINE_HOLDS(path, start, delay) \
  for (int f = 0; f < Frames; f++) begin \
    if (between(frame_q[f], since_q[f], (start) + 1, (start) + (delay) - 1)) begin \
      assert (32'(path.g_count.count_q) == (start) + (delay) - 32'(since_q[f])); \
      assert (path.g_count.pending_ctl_q == ctl_q[f]); \
    end \
    if (between(frame_q[f], since_q[f], (start) + (delay), (start) + (delay) + FftWords - 1)) begin \
      assert (32'(path.index_q) == 32'(since_q[f]) - (start) - (delay)); \
      assert (path.ctl_q == ctl_q[f]); \
    end \
  end \
  assert (path.g_count.pending_q == span((start) + 1, (start) + (delay) - 1)); \
  assert (path.valid_q == span((start) + (delay), (start) + (delay) + FftWords - 1)); \
  assert (path.first_q == span((start) + (delay), (start) + (delay))); \
  assert (path.valid_q || (path.index_q == '0));

module formal_fft_output
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         in_valid_i,
    input frame_ctl_t                   in_ctl_i,
    input fft_word_t                    in_data_i,
    input meta_record_t                 meta_record_i,
    input exp_record_t                  exp_record_i,
    input sat_report_t  [FftStages-4:0] sat_i,
    input logic                         watch_i
);

  localparam int unsigned EarlyStages = FftStages - 3;
  localparam int unsigned OwnStages = 3;
  localparam int unsigned Frames = 3;
  localparam int unsigned CountW = FrameIdW + 1;
  localparam int unsigned SinceW = 11;
  localparam logic [SinceW-1:0] SinceMax = '1;

  // cycles after word 0 at the port
  localparam int unsigned OddOut = 1 + stage_latency(FftStages - 2);
  localparam int unsigned C8Out = OddOut + stage_latency(FftStages - 1);
  localparam int unsigned LastOut = C8Out + stage_latency(FftStages);
  localparam int unsigned ReadStart = LastOut + FftWords;
  localparam int unsigned ReorderOut = LastOut + ReorderLatency;
  localparam int unsigned PartOut = ReorderOut + 1;
  localparam int unsigned ReportLast = FftWords;
  localparam int unsigned StageOut[OwnStages] = '{OddOut, C8Out, LastOut};

  typedef logic [CountW-1:0] count_t;

  logic        in_first;
  word_index_t word_q;
  logic        out_valid;
  logic        out_first;
  fft_meta_t   out_meta;
  fft_exp_t    out_exp;
  logic        out_sat;
  fft_word_t   out_data;

  hwk_fft_output dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid_i),
      .in_first_i   (in_first),
      .in_index_i   (word_q),
      .in_ctl_i     (in_ctl_i),
      .in_data_i    (in_data_i),
      .meta_record_i(meta_record_i),
      .exp_record_i (exp_record_i),
      .sat_i        (sat_i),
      .out_valid_o  (out_valid),
      .out_first_o  (out_first),
      .out_meta_o   (out_meta),
      .out_exp_o    (out_exp),
      .out_sat_o    (out_sat),
      .out_data_o   (out_data)
  );

  logic unused;

  assign unused = ^{out_valid, out_data};

  // the part leaves reset one cycle after its port, through its entry register
  logic rst_n;

  assign rst_n = dut.u_rst_entry.rst_no;

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  function automatic logic [SinceW-1:0] older(logic [SinceW-1:0] since);
    return (since == SinceMax) ? since : since + 1'b1;
  endfunction

  function automatic logic between(logic live, logic [SinceW-1:0] since, int unsigned low,
                                   int unsigned high);
    return live && (32'(since) >= low) && (32'(since) <= high);
  endfunction

  // frames of 512 words in consecutive cycles at the port
  assign in_first = in_valid_i && (word_q == '0);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (in_valid_i) begin
      word_q <= word_q + 1'b1;
    end
  end

  // records, arrivals and departures, counted one bit wider than the id
  count_t meta_count_q;
  count_t exp_count_q;
  count_t in_count_q;
  count_t out_count_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      meta_count_q <= '0;
      exp_count_q  <= '0;
      in_count_q   <= '0;
      out_count_q  <= '0;
    end else begin
      meta_count_q <= meta_count_q + count_t'(meta_record_i.valid);
      exp_count_q  <= exp_count_q + count_t'(exp_record_i.valid);
      in_count_q   <= in_count_q + count_t'(in_first);
      out_count_q  <= out_count_q + count_t'(out_first);
    end
  end

  // the newest two frames in the part, each with the cycles since its word 0 at the port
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
      ctl_q    <= {ctl_q[Frames-2:0], in_ctl_i};
      for (int f = 0; f < Frames; f++) begin
        since_q[f] <= older(f == 0 ? SinceW'(0) : since_q[f-1]);
      end
    end else begin
      for (int f = 0; f < Frames; f++) begin
        since_q[f] <= older(since_q[f]);
      end
    end
  end

  function automatic logic span(int unsigned low, int unsigned high);
    logic any;
    any = 1'b0;
    for (int f = 0; f < Frames; f++) begin
      any = any || between(frame_q[f], since_q[f], low, high);
    end
    return any;
  endfunction

  // A stage may report clipping for a frame from the cycle after its metadata record until
  // 512 cycles after its word 0 at the port, which is when the last pair reports its last word.
  count_t report_low;
  count_t late_low;
  count_t late_meta;

  function automatic count_t count(int unsigned low, int unsigned high);
    count_t total;
    total = '0;
    for (int f = 0; f < Frames; f++) begin
      total = total + count_t'(between(frame_q[f], since_q[f], low, high));
    end
    return total;
  endfunction

  assign report_low = in_count_q - count(0, ReportLast);
  assign late_low   = in_count_q - count(0, ReportLast + 1);
  assign late_meta  = meta_count_q - count_t'(dut.meta_record_q.valid);

  function automatic logic open_id(frame_id_t id, count_t low, count_t high);
    return count_t'(frame_id_t'(id - low[FrameIdW-1:0])) < count_t'(high - low);
  endfunction

  always_comb begin
    assume (started_q || !rst_ni);
    assume ((word_q == '0) || in_valid_i);
    if (!rst_n) begin
      assume (!in_valid_i);
      assume (!meta_record_i.valid);
      assume (!exp_record_i.valid);
    end
    assume (!meta_record_i.valid || ((meta_record_i.id == meta_count_q[FrameIdW-1:0])
            && (count_t'(meta_count_q - out_count_q) < count_t'(FrameIds))));
    assume (!exp_record_i.valid || ((exp_record_i.id == exp_count_q[FrameIdW-1:0])
            && (exp_count_q != meta_count_q)));
    assume (!in_first || ((in_ctl_i.id == in_count_q[FrameIdW-1:0])
            && (in_count_q != exp_count_q)));
    for (int k = 0; k < EarlyStages; k++) begin
      assume (!sat_i[k].hit || (rst_n && open_id(sat_i[k].id, report_low, meta_count_q)));
    end
  end

  // one frame chosen by the prover at its metadata record, with what was sent for it
  logic      watch_q;
  count_t    watch_number_q;
  fft_meta_t watch_meta_q;
  fft_exp_t  watch_exp_q;
  logic      watch_exp_seen_q;
  logic      watch_sat_q;
  frame_id_t watch_id;
  logic      watch_report;
  logic      watch_leaves;

  assign watch_id = watch_number_q[FrameIdW-1:0];
  assign watch_leaves = out_first && watch_q && (out_count_q == watch_number_q);

  always_comb begin
    watch_report = 1'b0;
    for (int k = 0; k < EarlyStages; k++) begin
      if (sat_i[k].hit && (sat_i[k].id == watch_id)) begin
        watch_report = 1'b1;
      end
    end
    for (int s = 0; s < OwnStages; s++) begin
      for (int f = 0; f < Frames; f++) begin
        if (between(
                frame_q[f], since_q[f], StageOut[s], StageOut[s] + FftWords - 1
            ) && (number_q[f] == watch_number_q) && dut.stage_sat[s+1]) begin
          watch_report = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      watch_q          <= 1'b0;
      watch_number_q   <= '0;
      watch_meta_q     <= '0;
      watch_exp_q      <= '0;
      watch_exp_seen_q <= 1'b0;
      watch_sat_q      <= 1'b0;
    end else if (!watch_q) begin
      if (meta_record_i.valid && watch_i) begin
        watch_q          <= 1'b1;
        watch_number_q   <= meta_count_q;
        watch_meta_q     <= meta_record_i.meta;
        watch_exp_seen_q <= 1'b0;
        watch_sat_q      <= 1'b0;
      end
    end else begin
      if (exp_record_i.valid && (exp_count_q == watch_number_q)) begin
        watch_exp_q      <= exp_record_i.exponent;
        watch_exp_seen_q <= 1'b1;
      end
      if (watch_report) begin
        watch_sat_q <= 1'b1;
      end
      if (watch_leaves) begin
        watch_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // every frame leaves once, 529 cycles after its word 0 at the port, reads the records of
      // its own id, and carries the metadata, exponent and clipping flag sent for it
      assert (out_first == span(PartOut, PartOut));
      assert (!dut.ord_first || (dut.ord_ctl.id == out_count_q[FrameIdW-1:0]));
      assert (!watch_leaves || watch_exp_seen_q);
      assert (!watch_leaves || (out_meta == watch_meta_q));
      assert (!watch_leaves || (out_exp == watch_exp_q));
      assert (!watch_leaves || (out_sat == watch_sat_q));
    end
  end

`ifdef REACH
  // one frame with one clipping report and no second reset, so that a short run reaches its exit
  always_comb begin
    assume (rst_ni || !started_q);
    assume (watch_i);
    assume (meta_record_i.valid == (rst_n && (meta_count_q == '0)));
    assume (exp_record_i.valid == (rst_n && (meta_count_q == count_t'(1)) && (exp_count_q == '0)));
    assume (in_valid_i == (rst_n && (exp_count_q == count_t'(1))
            && ((in_count_q == '0) || (word_q != '0))));
    assume (sat_i[0].hit == (rst_n && (exp_count_q == count_t'(1)) && (in_count_q == '0)));
    for (int k = 1; k < EarlyStages; k++) begin
      assume (!sat_i[k].hit);
    end
  end
`endif

  // reach task
  always_comb begin
    if (rst_n) begin
      cover (watch_leaves && out_sat && (out_meta == watch_meta_q) && (out_exp == watch_exp_q));
    end
  end

  // induction helpers
  logic meta_pending;
  logic exp_pending;
  logic sat_pending;
  logic own_found;

  assign meta_pending = dut.meta_record_q.valid && (dut.meta_record_q.id == watch_id);
  assign exp_pending  = dut.exp_record_q.valid && (dut.exp_record_q.id == watch_id);

  always_comb begin
    sat_pending = 1'b0;
    for (int k = 0; k < EarlyStages; k++) begin
      if (dut.sat_in_q[k].hit && (dut.sat_in_q[k].id == watch_id)) begin
        sat_pending = 1'b1;
      end
    end
    for (int s = 1; s <= OwnStages; s++) begin
      if (dut.own_sat_q[s].hit && (dut.own_sat_q[s].id == watch_id)) begin
        sat_pending = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // frames at the port
      assert (!frame_q[0] || (since_q[0] != '0));
      for (int f = 1; f < Frames; f++) begin
        assert (!frame_q[f] || frame_q[f-1]);
        assert (!frame_q[f] || (since_q[f] == SinceMax)
                || (32'(since_q[f]) >= 32'(since_q[f-1]) + FftWords));
        assert (!frame_q[f] || (number_q[f] + 1'b1 == number_q[f-1]));
      end
      assert (frame_q[0] || (word_q == '0));
      assert (!frame_q[0] || (32'(since_q[0]) >= FftWords) || (32'(word_q) == 32'(since_q[0])));
      assert (!frame_q[0] || (32'(since_q[0]) < FftWords) || (word_q == '0));
      assert (!frame_q[0] || (number_q[0] + 1'b1 == in_count_q));
      for (int f = 0; f < Frames; f++) begin
        assert (!frame_q[f] || (ctl_q[f].id == number_q[f][FrameIdW-1:0]));
      end
      assert (out_count_q + count(0, PartOut) == in_count_q);
      assert (count_t'(meta_count_q - exp_count_q) <= count_t'(meta_count_q - in_count_q));
      assert (count_t'(meta_count_q - in_count_q) <= count_t'(meta_count_q - out_count_q));
      assert (count_t'(meta_count_q - out_count_q) <= count_t'(FrameIds));

      // chosen frame
      assert (!watch_q
              || (count_t'(watch_number_q - out_count_q) < count_t'(meta_count_q - out_count_q)));
      assert (!watch_q || (watch_exp_seen_q
              == (count_t'(watch_number_q - out_count_q) < count_t'(exp_count_q - out_count_q))));

      // input register and stages
      assert (dut.in_first_q == span(1, 1));
      assert (!dut.in_first_q || (dut.in_ctl_q == ctl_q[0]));
      `FRAME_LINE_HOLDS(dut.u_odd.u_out_frame, 1, OddOut - 1)
      `FRAME_LINE_HOLDS(dut.u_c8.u_out_frame, OddOut, C8Out - OddOut)
      `FRAME_LINE_HOLDS(dut.u_last.u_out_frame, C8Out, LastOut - C8Out)

      // reorder buffer
      if (between(frame_q[0], since_q[0], LastOut + 1, SinceMax)) begin
        assert (dut.u_reorder.write_ctl_q == ctl_q[0]);
      end else if (frame_q[1]) begin
        assert (dut.u_reorder.write_ctl_q == ctl_q[1]);
      end
      assert (dut.u_reorder.read_start_q == span(ReadStart, ReadStart));
      if (between(frame_q[0], since_q[0], ReadStart, SinceMax)) begin
        assert (dut.u_reorder.read_ctl_q == ctl_q[0]);
      end else if (between(frame_q[1], since_q[1], ReadStart, SinceMax)) begin
        assert (dut.u_reorder.read_ctl_q == ctl_q[1]);
      end
      `FRAME_LINE_HOLDS(dut.u_reorder.u_out_frame, ReadStart, ReorderOut - ReadStart)
      assert (dut.out_first_q == out_first);

      // registered records and clipping reports
      assert (!dut.meta_record_q.valid
              || (dut.meta_record_q.id == frame_id_t'(meta_count_q[FrameIdW-1:0] - 1'b1)));
      assert (!dut.meta_record_q.valid || (exp_count_q != meta_count_q));
      assert (!dut.exp_record_q.valid
              || (dut.exp_record_q.id == frame_id_t'(exp_count_q[FrameIdW-1:0] - 1'b1)));
      assert (!dut.exp_record_q.valid || (in_count_q != exp_count_q));
      for (int k = 0; k < EarlyStages; k++) begin
        assert (!dut.sat_in_q[k].hit || open_id(dut.sat_in_q[k].id, late_low, late_meta));
      end
      for (int s = 0; s < OwnStages; s++) begin
        own_found = 1'b0;
        for (int f = 0; f < Frames; f++) begin
          if (between(
                  frame_q[f], since_q[f], StageOut[s] + 1, StageOut[s] + FftWords
              ) && (dut.own_sat_q[s+1].id == ctl_q[f].id)) begin
            own_found = 1'b1;
          end
        end
        assert (!dut.own_sat_q[s+1].hit || own_found);
      end

      // records of the chosen frame
      if (watch_q) begin
        if (meta_pending) begin
          assert (dut.meta_record_q.meta == watch_meta_q);
          assert (!watch_sat_q);
          assert (!sat_pending);
          assert (!watch_exp_seen_q);
        end else begin
          assert (dut.meta_q[watch_id] == watch_meta_q);
          assert ((dut.sat_q[watch_id] || sat_pending) == watch_sat_q);
        end
        if (watch_exp_seen_q && exp_pending) begin
          assert (dut.exp_record_q.exponent == watch_exp_q);
        end
        if (watch_exp_seen_q && !exp_pending) begin
          assert (dut.exp_q[watch_id] == watch_exp_q);
        end
      end
    end
  end

endmodule
