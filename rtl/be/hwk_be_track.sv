`include "hwk_assert.svh"

module hwk_be_track
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_lock_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  carr_rate_t                   l1_if_rate_i,
    input  carr_rate_t                   l2_if_rate_i,
    output logic                         lock_valid_o,
    output lock_in_t                     lock_o,
    input  logic                         lock_credit_i,
    input  logic                         lock_valid_i,
    input  lock_out_t                    lock_i,
    output logic                         ho_in_valid_o,
    output ho_in_t                       ho_in_o,
    input  logic                         ho_in_credit_i,
    input  logic                         ho_out_valid_i,
    input  ho_out_t                      ho_out_i,
    input  logic                         entry_dump_i,
    input  dump_ctx_t                    entry_ctx_i,
    input  logic                         disc_valid_i,
    input  disc_out_t                    disc_i,
    input  logic                         issue_pop_i,
    input  logic                         done_pop_i,
    output logic                         filter_valid_o,
    output filter_in_t                   filter_o,
    input  logic                         filter_credit_i,
    input  logic                         filter_valid_i,
    input  loop_result_t                 filter_i,
    output logic                         result_valid_o,
    output loop_result_t                 result_o,
    output ho_out_t                      ho_o,
    output dump_ctx_t                    issue_ctx_o,
    output dump_ctx_t                    done_ctx_o,
    output logic         [RobCountW+1:0] in_flight_o,
    output logic         [RobCountW-1:0] ho_count_o
);

  localparam int unsigned ResultCountW = $clog2(ResultDepth + 1);
  localparam int unsigned HoFifoCountW = $clog2(HoDepth + 1);

  // dump contexts, with one pointer per step
  logic lock_send;
  logic filter_issue;
  channel_t lock_head_chan;
  lock_flags_t lock_head_flags;
  disc_t lock_phase_err;
  disc_t lock_code_err;
  logic [RobCountW-1:0] disc_count;
  logic [RobCountW-1:0] lock_count;
  logic [ResultCountW-1:0] result_count;
  dump_ctx_t lock_ctx;
  dump_ctx_t filter_ctx;
  logic filter_fetched;
  ho_report_t ho_report;

  logic disc_valid;
  disc_t disc_phase;
  disc_t disc_code;
  disc_t disc_freq;
  logic lock_out_valid;
  lock_out_t lock_out;
  channel_t entry_at_disc;

  // record fields in the specified order
  assign ho_report = '{hyp: ho_o.status.hyp, pass: ho_o.status.pass, state: ho_o.status.phase};

  hwk_be_ctx_buf u_ctx_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .entry_dump_i      (entry_dump_i),
      .entry_ctx_i       (entry_ctx_i),
      .disc_valid_i      (disc_valid),
      .disc_i            ({disc_phase, disc_code, disc_freq}),
      .lock_send_i       (lock_send),
      .lock_valid_i      (lock_out_valid),
      .lock_i            (lock_out),
      .filter_issue_i    (filter_issue),
      .issue_pop_i       (issue_pop_i),
      .ho_mode_valid_i   (ho_o.mode_valid),
      .ho_mode_i         (ho_o.mode),
      .ho_report_i       (ho_report),
      .done_pop_i        (done_pop_i),
      .lock_ctx_o        (lock_ctx),
      .disc_chan_o       (entry_at_disc),
      .lock_phase_err_o  (lock_phase_err),
      .lock_code_err_o   (lock_code_err),
      .filter_lock_chan_o(lock_head_chan),
      .filter_flags_o    (lock_head_flags),
      .filter_fetched_o  (filter_fetched),
      .filter_ctx_o      (filter_ctx),
      .issue_ctx_o       (issue_ctx_o),
      .done_ctx_o        (done_ctx_o)
  );

  // discriminator results, which go straight into the context buffer
  logic disc_fifo_valid;

  assign disc_valid = disc_valid_i;
  assign disc_phase = disc_i.phase_err;
  assign disc_code  = disc_i.code_err;
  assign disc_freq  = disc_i.freq_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_count <= '0;
    end else begin
      disc_count <= disc_count + RobCountW'(disc_valid) - RobCountW'(lock_send);
    end
  end

  assign disc_fifo_valid = (disc_count != '0);

  // lock part crossing
  lock_in_t lock_in;
  logic ho_send;
  ho_in_t ho_in;
  logic ho_out_valid;
  ho_out_t ho_out;
  logic lock_fifo_valid;
  logic lock_room;
  logic ho_room;
  logic ho_take;
  logic [LockCreditW-1:0] lock_credit_q;
  logic [HoCreditW-1:0] ho_credit_q;

  // the lock part returns one credit for every entry it takes from its own fifo
  assign lock_room = (lock_credit_q != '0);
  assign ho_room   = (ho_credit_q != '0);
  assign lock_send = disc_fifo_valid && lock_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_credit_q <= LockCreditW'(LockCredits);
      ho_credit_q   <= HoCreditW'(HoCredits);
    end else begin
      lock_credit_q <= lock_credit_q - LockCreditW'(lock_send) + LockCreditW'(lock_credit_i);
      ho_credit_q   <= ho_credit_q - HoCreditW'(ho_take) + HoCreditW'(ho_in_credit_i);
    end
  end

  // entries to the lock part
  logic lock_valid_q;
  lock_in_t lock_q;
  logic ho_in_valid_q;
  ho_in_t ho_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_valid_q  <= 1'b0;
      ho_in_valid_q <= 1'b0;
    end else begin
      lock_valid_q  <= lock_send;
      ho_in_valid_q <= ho_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lock_send) begin
      lock_q <= lock_in;
    end
    if (ho_take) begin
      ho_in_q <= ho_in;
    end
  end

  assign lock_valid_o = lock_valid_q;
  assign lock_o = lock_q;
  assign ho_in_valid_o = ho_in_valid_q;
  assign ho_in_o = ho_in_q;
  assign lock_out_valid = lock_valid_i;
  assign lock_out = lock_i;
  assign ho_out_valid = ho_out_valid_i;
  assign ho_out = ho_out_i;

  always_comb begin
    lock_in = '0;
    lock_in.chan = lock_ctx.chan;
    lock_in.mode = lock_ctx.mode;
    lock_in.block = lock_ctx.tag.block;
    lock_in.offset = lock_ctx.tag.offset;
    lock_in.period = lock_ctx.tag.period;
    lock_in.prompt = lock_ctx.prompt;
    lock_in.phase_err = lock_phase_err;
    lock_in.code_err = lock_code_err;
  end

  // lock outputs also go straight into the context buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_count <= '0;
    end else begin
      lock_count <= lock_count + RobCountW'(lock_out_valid) - RobCountW'(filter_issue);
    end
  end

  assign lock_fifo_valid = (lock_count != '0);

  // loop filter entries
  // The arithmetic part starts the filter in its own slots. The dump goes to the handover
  // sequencer as soon as it is ready, which can be before its filter entry.
  logic [CoefSetW-1:0] set_index;
  logic filter_valid;
  logic result_fifo_ready;
  logic result_fifo_valid;
  logic code_held;
  logic ho_sent_q;
  filter_in_t filter_in;

  // An entry is sent only when the result fifo has room for it and for the results still in the
  // arithmetic part. The handover fifo then needs one place more for the dump sent ahead of its
  // filter entry.
  localparam int unsigned FlightW = $clog2(ResultDepth + 1);

  logic [FlightW-1:0] filter_flight_q;
  logic [FilterCreditW-1:0] filter_credit_q;
  logic result_room;
  logic filter_room;

  assign result_room = (32'(result_count) + 32'(filter_flight_q) < ResultDepth);
  assign filter_room = (filter_credit_q != '0);
  assign ho_send = lock_fifo_valid && filter_fetched && !ho_sent_q;
  assign ho_take = ho_send && ho_room;
  assign filter_issue = lock_fifo_valid && filter_fetched && (ho_sent_q || ho_room)
      && filter_room && result_room;
  assign filter_valid = filter_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_flight_q <= '0;
      filter_credit_q <= FilterCreditW'(FilterCredits);
    end else begin
      filter_flight_q <= filter_flight_q + FlightW'(filter_issue) - FlightW'(filter_valid);
      filter_credit_q <= filter_credit_q - FilterCreditW'(filter_issue)
          + FilterCreditW'(filter_credit_i);
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ho_sent_q <= 1'b0;
    end else begin
      ho_sent_q <= (ho_sent_q || ho_take) && !filter_issue;
    end
  end
  assign set_index = {filter_ctx.coef_set, lock_head_flags.state == LockPll};
  assign code_held = (filter_ctx.mode == ModeClSearch) || (filter_ctx.mode == ModeClVerify);

  // the first cl dump after a takeover hides the half cycle that its own step removes
  logic  half_cycle;
  disc_t filter_phase_err;

  assign half_cycle = filter_ctx.cl_first && filter_ctx.prompt.i[AccW-1];
  assign filter_phase_err = half_cycle ? filter_ctx.phase_err + disc_t'(16'h8000) :
      filter_ctx.phase_err;

  always_comb begin
    ho_in = '0;
    ho_in.chan = filter_ctx.chan;
    ho_in.mode = filter_ctx.mode;
    ho_in.period = filter_ctx.tag.period;
    ho_in.code_lock = lock_head_flags.code_lock;
    ho_in.state = lock_head_flags.state;
    ho_in.prompt = filter_ctx.prompt;
    ho_in.arms = filter_ctx.cl_arms;
  end

  assign filter_in = '{
          chan: filter_ctx.chan,
          set_index: set_index,
          length: filter_ctx.length,
          phase_err: filter_phase_err,
          code_err: code_held ? disc_t'(0) : filter_ctx.code_err,
          freq_err: filter_ctx.cl_first ? disc_t'(0) : filter_ctx.freq_err,
          accel: filter_ctx.state.accel,
          freq: filter_ctx.state.freq,
          code: filter_ctx.state.code,
          if_rate: filter_ctx.l2 ? l2_if_rate_i : l1_if_rate_i
      };

  // the entry is held until the next one, which the arithmetic part relies on
  logic filter_valid_q;
  filter_in_t filter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= 1'b0;
    end else begin
      filter_valid_q <= filter_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (filter_issue) begin
      filter_q <= filter_in;
    end
  end

  assign filter_valid_o = filter_valid_q;
  assign filter_o = filter_q;

  hwk_fifo_sync #(
      .Width($bits(loop_result_t)),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (filter_valid),
      .in_ready_o (result_fifo_ready),
      .in_data_i  (filter_i),
      .out_valid_o(result_fifo_valid),
      .out_ready_i(issue_pop_i),
      .out_data_o (result_o),
      .count_o    (result_count)
  );

  // handover changes, one per dump in queue order
  logic ho_fifo_ready;
  logic ho_fifo_valid;
  logic [HoFifoCountW-1:0] ho_count;

  hwk_fifo_sync #(
      .Width($bits(ho_out_t)),
      .Depth(HoDepth)
  ) u_ho_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ho_out_valid),
      .in_ready_o (ho_fifo_ready),
      .in_data_i  (ho_out),
      .out_valid_o(ho_fifo_valid),
      .out_ready_i(issue_pop_i),
      .out_data_o (ho_o),
      .count_o    (ho_count)
  );

  assign result_valid_o = result_fifo_valid && ho_fifo_valid;
  assign in_flight_o = (RobCountW + 2)'(disc_count) + (RobCountW + 2)'(lock_count)
      + (RobCountW + 2)'(result_count);
  assign ho_count_o = RobCountW'(ho_count);

  `HWK_ASSERT(disc_space_a, disc_valid |-> (32'(disc_count) < RobDepth), clk_i, rst_ni)
  `HWK_ASSERT(lock_space_a, lock_out_valid |-> (32'(lock_count) < RobDepth), clk_i, rst_ni)
  `HWK_ASSERT(disc_tag_a, disc_valid |-> (disc_i.chan == entry_at_disc), clk_i, rst_ni)
  `HWK_ASSERT(result_space_a, filter_valid |-> result_fifo_ready, clk_i, rst_ni)
  `HWK_ASSERT(ho_space_a, ho_out_valid |-> ho_fifo_ready, clk_i, rst_ni)
  `HWK_ASSERT(filter_flight_a, 32'(filter_flight_q) <= ResultDepth, clk_i, rst_ni)
  `HWK_ASSERT(ho_order_a, issue_pop_i |-> ho_fifo_valid && (ho_o.chan == issue_ctx_o.chan), clk_i,
              rst_ni)
  `HWK_ASSERT(lock_order_a, filter_issue |-> (lock_head_chan == filter_ctx.chan), clk_i, rst_ni)

endmodule
