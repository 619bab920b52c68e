`include "hwk_assert.svh"

module hwk_corr_front
  import hwk_pkg::*;
  import hwk_corr_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  lfsr_state_t              lfsr_poly_i,
    input  lfsr_state_t  [LfsrW-1:0] jump_row_i,
    input  logic                     visit_valid_i,
    output logic                     visit_ready_o,
    input  visit_t                   visit_i,
    output logic                     ring_req_valid_o,
    input  logic                     ring_req_ready_i,
    output ring_req_t                ring_req_o,
    input  logic                     ring_valid_i,
    input  logic         [      1:0] entry_free_i,
    input  logic         [      1:0] acc_free_i,
    input  logic                     wb_free_i,
    input  logic                     marker_done_i,
    output visit_param_t             param_o,
    output run_state_t               state_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned EntryFreeW = $clog2(EntryQueue + 1);
  localparam int unsigned AccFreeW = $clog2(AccQueue + 1);
  localparam int unsigned WbFreeW = $clog2(WbQueue + 1);

  logic                         accept;
  logic                         start;
  logic                         consume;
  logic                         request_fire;
  logic                         setup_done_next;
  logic                         setup_busy_q;
  logic                         setup_busy_d;
  logic                         requested_q;
  logic                         requested_d;
  logic        [           1:0] marker_count_q;
  logic        [           1:0] marker_count_d;
  logic        [EntryFreeW-1:0] entry_free_q;
  logic        [EntryFreeW-1:0] entry_free_d;
  logic        [  AccFreeW-1:0] acc_free_q;
  logic        [  AccFreeW-1:0] acc_free_d;
  logic        [   WbFreeW-1:0] wb_free_q;
  logic        [   WbFreeW-1:0] wb_free_d;
  logic                         credit_ok_d;
  beat_t                        beat_q;
  logic                         first_q;
  logic                         last_q;
  logic        [           1:0] streams_q;
  lfsr_state_t                  lfsr_poly_q;
  lfsr_state_t [     LfsrW-1:0] jump_row_q;

  // The polynomial and the jump matrix are host settings that hold while channels run, so the
  // setup stage takes them through a register.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_poly_q <= '0;
      jump_row_q  <= '0;
    end else begin
      lfsr_poly_q <= lfsr_poly_i;
      jump_row_q  <= jump_row_i;
    end
  end

  assign accept = visit_valid_i && visit_ready_o;
  assign start = accept && !visit_i.marker;
  assign consume = ring_valid_i && first_q;
  assign request_fire = ring_req_valid_o && ring_req_ready_i;

  // beat position of the running stream, kept apart from the nco's identical counter
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      first_q <= 1'b1;
      last_q  <= 1'b0;
    end else if (ring_valid_i) begin
      beat_q  <= beat_q + 1'b1;
      first_q <= last_q;
      last_q  <= (beat_q == beat_t'(VisitBeats - 2));
    end
  end

  hwk_corr_setup u_setup (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .lfsr_poly_i(lfsr_poly_q),
      .jump_row_i (jump_row_q),
      .start_i    (start),
      .visit_i    (visit_i),
      .consume_i  (consume),
      .done_next_o(setup_done_next),
      .param_o    (param_o),
      .state_o    (state_o)
  );

  // A visit is taken while setup is free, the marker queue has room and one entry is free. A
  // marker takes its entry when it is taken, and the registered ready cannot tell a marker from a
  // visit, which is why every visit waits for the entry. Marker room comes back one cycle after
  // the merge queues the marker, so this count can only run ahead of the queue.
  always_comb begin
    setup_busy_d = setup_busy_q;
    if (start) begin
      setup_busy_d = 1'b1;
    end else if (consume) begin
      setup_busy_d = 1'b0;
    end
    marker_count_d = marker_count_q + 2'(accept && visit_i.marker) - 2'(marker_done_i);
  end

  // queue room, taken at the ring request and by markers, and handed back by the merge
  // The dump sums are counted in the merge's sum fifo only. The entry output register holds a sum
  // only beside a dump entry and has no room for one while it holds an epoch token or a marker.
  always_comb begin
    entry_free_d = entry_free_q + EntryFreeW'(entry_free_i) - EntryFreeW'(accept && visit_i.marker)
                 - (request_fire ? EntryFreeW'(EntriesPerVisit) : '0);
    acc_free_d = acc_free_q + AccFreeW'(acc_free_i) - AccFreeW'(request_fire);
    wb_free_d = wb_free_q + WbFreeW'(wb_free_i) - WbFreeW'(request_fire);
    credit_ok_d = (32'(entry_free_d) >= EntriesPerVisit) && (acc_free_d != '0) && (wb_free_d != '0);
  end

  // once a visit is set up, its ring request waits only for queue room
  always_comb begin
    requested_d = requested_q;
    if (request_fire) begin
      requested_d = 1'b1;
    end else if (consume) begin
      requested_d = 1'b0;
    end
  end

  // both handshake outputs are registered from the next state
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      setup_busy_q <= 1'b0;
      requested_q <= 1'b0;
      marker_count_q <= '0;
      entry_free_q <= EntryFreeW'(EntryQueue);
      acc_free_q <= AccFreeW'(AccQueue - 1);
      wb_free_q <= WbFreeW'(WbQueue);
      visit_ready_o <= 1'b0;
      ring_req_valid_o <= 1'b0;
      streams_q <= '0;
    end else begin
      setup_busy_q <= setup_busy_d;
      requested_q <= requested_d;
      marker_count_q <= marker_count_d;
      entry_free_q <= entry_free_d;
      acc_free_q <= acc_free_d;
      wb_free_q <= wb_free_d;
      visit_ready_o <= !setup_busy_d && marker_count_d != 2'd2 && entry_free_d != '0;
      ring_req_valid_o <= setup_done_next && !requested_d && credit_ok_d;
      streams_q <= streams_q + 2'(request_fire) - 2'(ring_valid_i && last_q);
    end
  end

  assign ring_req_o = '{band: band_e'(param_o.l2), ring_block: ring_block_t'(param_o.block)};

  `HWK_ASSERT(ring_expected_a, ring_valid_i |-> streams_q != '0, clk_i, rst_ni)
  `HWK_ASSERT(one_stream_ahead_a, request_fire |-> streams_q <= 2'd1, clk_i, rst_ni)
  `HWK_ASSERT(ring_req_hold_a, ring_req_valid_o && !ring_req_ready_i |=> ring_req_valid_o && $stable
                               (ring_req_o), clk_i, rst_ni)
  `HWK_ASSERT(marker_entry_free_a, accept && visit_i.marker |-> entry_free_q != '0, clk_i, rst_ni)
  `HWK_ASSERT(
      free_bounded_a,
      32'(entry_free_q) <= EntryQueue && 32'(acc_free_q) < AccQueue && 32'(wb_free_q) <= WbQueue,
      clk_i, rst_ni)
  `HWK_ASSERT(beat_flags_a,
              first_q == (beat_q == '0) && last_q == (beat_q == beat_t'(VisitBeats - 1)), clk_i,
              rst_ni)
  `HWK_ASSERT_KNOWN(visit_valid_known_a, visit_valid_i, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ring_valid_known_a, ring_valid_i, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(out_valid_known_a, {visit_ready_o, ring_req_valid_o}, clk_i, rst_ni)

endmodule
