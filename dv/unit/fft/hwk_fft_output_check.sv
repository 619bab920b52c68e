`include "hwk_assert.svh"

module hwk_fft_output_check
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_n,
    input logic                         in_first_i,
    input frame_ctl_t                   in_ctl_i,
    input meta_record_t                 meta_record_i,
    input exp_record_t                  exp_record_i,
    input sat_report_t  [FftStages-4:0] sat_i,
    input logic         [          3:0] stage_valid,
    input logic         [          3:1] stage_sat,
    input logic                         ord_first,
    input frame_ctl_t                   ord_ctl,
    input logic                         out_first_o,
    input fft_meta_t                    out_meta_o,
    input fft_exp_t                     out_exp_o,
    input logic                         out_sat_o
);

  localparam int unsigned EarlyStages = FftStages - 3;
  localparam int unsigned OwnStages = 3;
  localparam int unsigned Frames = 3;
  localparam int unsigned CountW = FrameIdW + 1;
  localparam int unsigned SinceW = 11;
  localparam logic [SinceW-1:0] SinceMax = '1;
  localparam int unsigned OddOut = 1 + stage_latency(FftStages - 2);
  localparam int unsigned C8Out = OddOut + stage_latency(FftStages - 1);
  localparam int unsigned LastOut = C8Out + stage_latency(FftStages);
  localparam int unsigned PartOut = LastOut + ReorderLatency + 1;
  localparam int unsigned ReportLast = FftWords;
  localparam int unsigned StageOut[OwnStages] = '{OddOut, C8Out, LastOut};

  typedef logic [CountW-1:0] count_t;

  function automatic logic [SinceW-1:0] older(logic [SinceW-1:0] since);
    return (since == SinceMax) ? since : since + 1'b1;
  endfunction

  function automatic logic between(logic live, logic [SinceW-1:0] since, int unsigned low,
                                   int unsigned high);
    return live && (32'(since) >= low) && (32'(since) <= high);
  endfunction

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
      in_count_q   <= in_count_q + count_t'(in_first_i);
      out_count_q  <= out_count_q + count_t'(out_first_o);
    end
  end

  // the newest three frames in the part, each with the cycles since its word 0 at the port
  logic   [Frames-1:0]             frame_q;
  logic   [Frames-1:0][SinceW-1:0] since_q;
  count_t [Frames-1:0]             number_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_q  <= '0;
      since_q  <= '0;
      number_q <= '0;
    end else if (in_first_i) begin
      frame_q  <= {frame_q[Frames-2:0], 1'b1};
      number_q <= {number_q[Frames-2:0], in_count_q};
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
  // 512 cycles after its word 0 at the port.
  count_t report_low;

  always_comb begin
    report_low = in_count_q;
    for (int f = 0; f < Frames; f++) begin
      report_low = report_low - count_t'(between(frame_q[f], since_q[f], 0, ReportLast));
    end
  end

  function automatic logic open_id(frame_id_t id);
    return count_t'(frame_id_t'(id - report_low[FrameIdW-1:0])) < count_t'(meta_count_q - report_low);
  endfunction

  logic [EarlyStages-1:0] early_open;

  always_comb begin
    for (int k = 0; k < EarlyStages; k++) begin
      early_open[k] = !sat_i[k].hit || open_id(sat_i[k].id);
    end
  end

  // clipping in the part's own stages, by the frame that the timing puts there
  logic      [OwnStages-1:0] own_window;
  logic      [OwnStages-1:0] own_hit;
  frame_id_t [OwnStages-1:0] own_id;

  always_comb begin
    for (int s = 0; s < OwnStages; s++) begin
      own_window[s] = 1'b0;
      own_id[s]     = '0;
      for (int f = 0; f < Frames; f++) begin
        if (between(frame_q[f], since_q[f], StageOut[s], StageOut[s] + FftWords - 1)) begin
          own_window[s] = 1'b1;
          own_id[s]     = number_q[f][FrameIdW-1:0];
        end
      end
      own_hit[s] = own_window[s] && stage_sat[s+1];
    end
  end

  // what was sent for each frame in flight, by id
  logic      [FrameIds-1:0] live_q;
  fft_meta_t [FrameIds-1:0] meta_q;
  fft_exp_t  [FrameIds-1:0] exp_q;
  logic      [FrameIds-1:0] exp_seen_q;
  logic      [FrameIds-1:0] sat_q;
  frame_id_t                out_id;

  assign out_id = out_count_q[FrameIdW-1:0];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      live_q     <= '0;
      meta_q     <= '0;
      exp_q      <= '0;
      exp_seen_q <= '0;
      sat_q      <= '0;
    end else begin
      if (out_first_o) begin
        live_q[out_id] <= 1'b0;
      end
      if (meta_record_i.valid) begin
        live_q[meta_record_i.id]     <= 1'b1;
        meta_q[meta_record_i.id]     <= meta_record_i.meta;
        exp_seen_q[meta_record_i.id] <= 1'b0;
        sat_q[meta_record_i.id]      <= 1'b0;
      end
      if (exp_record_i.valid) begin
        exp_q[exp_record_i.id]      <= exp_record_i.exponent;
        exp_seen_q[exp_record_i.id] <= 1'b1;
      end
      for (int k = 0; k < EarlyStages; k++) begin
        if (sat_i[k].hit) begin
          sat_q[sat_i[k].id] <= 1'b1;
        end
      end
      for (int s = 0; s < OwnStages; s++) begin
        if (own_hit[s]) begin
          sat_q[own_id[s]] <= 1'b1;
        end
      end
    end
  end

  // records, frames and reports arrive in the order and windows that the proof assumes
  `HWK_ASSERT(
      output_meta_order_a,
      meta_record_i.valid |-> (meta_record_i.id == meta_count_q[FrameIdW-1:0]) && (count_t'(meta_count_q - out_count_q) < count_t'(FrameIds)),
      clk_i, rst_n)
  `HWK_ASSERT(
      output_exp_order_a,
      exp_record_i.valid |-> (exp_record_i.id == exp_count_q[FrameIdW-1:0]) && (exp_count_q != meta_count_q),
      clk_i, rst_n)
  `HWK_ASSERT(
      output_in_order_a,
      in_first_i |-> (in_ctl_i.id == in_count_q[FrameIdW-1:0]) && (in_count_q != exp_count_q),
      clk_i, rst_n)
  `HWK_ASSERT(output_report_window_a, &early_open, clk_i, rst_n)
  `HWK_ASSERT(output_stage_valid_a, stage_valid[OwnStages:1] == own_window, clk_i, rst_n)

  // every frame leaves once, reads the records of its own id, and carries what was sent for it
  `HWK_ASSERT(output_first_a, out_first_o == span(PartOut, PartOut), clk_i, rst_n)
  `HWK_ASSERT(output_read_id_a, ord_first |-> (ord_ctl.id == out_id), clk_i, rst_n)
  `HWK_ASSERT(output_live_a, out_first_o |-> live_q[out_id] && exp_seen_q[out_id], clk_i, rst_n)
  `HWK_ASSERT(output_meta_a, out_first_o |-> (out_meta_o == meta_q[out_id]), clk_i, rst_n)
  `HWK_ASSERT(output_exp_a, out_first_o |-> (out_exp_o == exp_q[out_id]), clk_i, rst_n)
  `HWK_ASSERT(output_sat_a, out_first_o |-> (out_sat_o == sat_q[out_id]), clk_i, rst_n)

endmodule

bind hwk_fft_output hwk_fft_output_check u_check (.*);
