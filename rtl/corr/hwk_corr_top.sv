`include "hwk_assert.svh"

module hwk_corr_top
  import hwk_pkg::*;
  import hwk_corr_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  lfsr_state_t             lfsr_poly_i,
    input  lfsr_state_t [LfsrW-1:0] jump_row_i,
    input  logic                    visit_valid_i,
    output logic                    visit_ready_o,
    input  visit_t                  visit_i,
    output logic                    ring_req_valid_o,
    input  logic                    ring_req_ready_i,
    output ring_req_t               ring_req_o,
    input  logic                    ring_valid_i,
    input  sample_duo_t             ring_data_i,
    output logic                    wb_valid_o,
    input  logic                    wb_ready_i,
    output writeback_t              wb_o,
    output logic                    be_valid_o,
    input  logic                    be_ready_i,
    output be_entry_t               be_entry_o,
    output acc_t                    be_acc_o,
    output logic                    latch_valid_o,
    output latch_t                  latch_o
);

  localparam int unsigned EntryDepth = 8;
  localparam int unsigned AccDepth = 3;
  localparam int unsigned AccCountW = $clog2(AccDepth + 1);
  localparam int unsigned WbDepth = 2;
  localparam int unsigned EntryW = $bits(be_entry_t);
  localparam int unsigned EntryCountW = $clog2(EntryDepth + 1);
  localparam int unsigned WbCountW = $clog2(WbDepth + 1);
  localparam int unsigned InflightW = 3;
  localparam int unsigned EntriesPerVisit = 2;

  // visit intake
  logic                                                               accept;
  logic                                                               setup_busy_q;
  logic          [             1:0]                                   marker_count_q;
  be_entry_t     [             1:0]                                   marker_entry_q;
  be_entry_t     [             1:0]                                   marker_entry_d;
  logic          [             1:0][InflightW-1:0]                    marker_wait_q;
  logic          [             1:0][InflightW-1:0]                    marker_wait_d;
  logic                                                               setup_done;
  visit_param_t                                                       setup_param;
  run_state_t                                                         setup_state;
  logic                                                               requested_q;
  logic                                                               request_fire;
  logic                                                               credit_ok;

  // stream
  beat_t                                                              beat_q;
  logic                                                               first_beat;
  logic                                                               first_q;
  logic                                                               last_q;
  logic                                                               last_beat;
  logic          [             1:0]                                   streams_q;
  logic          [   InflightW-1:0]                                   inflight_q;

  // nco to datapath
  logic                                                               lane_valid;
  logic                                                               lane_first;
  logic                                                               lane_last;
  beat_t                                                              lane_beat;
  sample_duo_t                                                        lane_duo;
  logic          [    NumLanes-1:0][         15:0]                    lane_phase;
  arm_replica_t  [    NumLanes-1:0]                                   lane_replica;
  logic          [    NumLanes-1:0]                                   lane_after;
  logic                                                               end_valid;
  visit_param_t                                                       end_param;
  run_state_t                                                         end_state;
  logic                                                               end_dumped;
  offset_t                                                            end_dump_offset;
  period_count_t                                                      end_dump_period;
  logic                                                               sums_valid;
  part_t         [             1:0][  NumArms-1:0][NumSlots-1:0][1:0] sums;

  // finish
  logic                                                               fin_valid_q;
  acc_t                                                               fin_sum_q;
  acc_t                                                               fin_rest_q;
  cycle_count_t                                                       fin_int_q;
  writeback_t                                                         wb_d;

  // output queues
  logic          [             1:0]                                   push_pending_q;
  be_entry_t     [             1:0]                                   push_entry_q;
  acc_t                                                               push_acc_q;
  logic                                                               acc_push;
  logic          [$bits(acc_t)-1:0]                                   acc_pop_data;
  logic                                                               acc_pop;
  logic                                                               acc_ready;
  logic                                                               acc_valid;
  logic          [   AccCountW-1:0]                                   acc_count;
  logic          [     AccCountW:0]                                   acc_reserved_q;
  logic                                                               entry_push;
  logic                                                               entry_ready;
  logic          [      EntryW-1:0]                                   entry_push_data;
  logic          [      EntryW-1:0]                                   entry_pop_data;
  logic          [ EntryCountW-1:0]                                   entry_count;
  logic          [   EntryCountW:0]                                   entry_reserved_q;
  logic                                                               marker_push;
  logic                                                               wb_push;
  logic                                                               wb_ready;
  logic          [    WbCountW-1:0]                                   wb_count;
  logic          [      WbCountW:0]                                   wb_reserved_q;
  logic          [             1:0]                                   entries_planned;

  // markers wait in a two-entry queue while later visits go ahead, each with the count of
  // earlier visits still to finish
  assign visit_ready_o = !setup_busy_q && marker_count_q != 2'd2;
  assign accept = visit_valid_i && visit_ready_o;

  always_comb begin
    marker_entry_d = marker_entry_q;
    marker_wait_d  = marker_wait_q;
    for (int unsigned k = 0; k < 2; k++) begin
      if (fin_valid_q && marker_wait_d[k] != '0) begin
        marker_wait_d[k] = marker_wait_d[k] - 1'b1;
      end
    end
    if (marker_push) begin
      marker_entry_d[0] = marker_entry_d[1];
      marker_wait_d[0]  = marker_wait_d[1];
    end
    if (accept && visit_i.marker) begin
      marker_entry_d[marker_count_q-2'(marker_push)] = '{
          kind: EntryMarker,
          chan: visit_i.chan,
          gen: visit_i.ctl.gen,
          block: visit_i.block,
          offset: '0,
          period: '0
      };
      marker_wait_d[marker_count_q-2'(marker_push)] = inflight_q - InflightW'(fin_valid_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_busy_q   <= 1'b0;
      marker_count_q <= '0;
      marker_entry_q <= '0;
      marker_wait_q  <= '0;
    end else begin
      if (accept && !visit_i.marker) begin
        setup_busy_q <= 1'b1;
      end else if (ring_valid_i && first_beat) begin
        setup_busy_q <= 1'b0;
      end
      marker_count_q <= marker_count_q + 2'(accept && visit_i.marker) - 2'(marker_push);
      marker_entry_q <= marker_entry_d;
      marker_wait_q  <= marker_wait_d;
    end
  end

  hwk_corr_setup u_setup (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lfsr_poly_i(lfsr_poly_i),
      .jump_row_i (jump_row_i),
      .start_i    (accept && !visit_i.marker),
      .visit_i    (visit_i),
      .consume_i  (ring_valid_i && first_beat),
      .done_o     (setup_done),
      .param_o    (setup_param),
      .state_o    (setup_state)
  );

  // ring request once the visit is set up and its outputs have room
  // a waiting marker keeps one entry free, so no later visit can queue ahead of it
  assign credit_ok = (32'(entry_count) + 32'(entry_reserved_q) + 32'(marker_count_q) + EntriesPerVisit
                      <= EntryDepth)
                  && (32'(acc_count) + 32'(acc_reserved_q) + 1 <= AccDepth)
                  && (32'(wb_count) + 32'(wb_reserved_q) + 1 <= WbDepth);
  assign ring_req_valid_o = setup_done && !requested_q && credit_ok;
  assign ring_req_o = '{
          band: setup_param.l2 ? BandL2 : BandL1,
          ring_block: ring_block_t'(setup_param.block)
      };
  assign request_fire = ring_req_valid_o && ring_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= 1'b0;
    end else if (request_fire) begin
      requested_q <= 1'b1;
    end else if (ring_valid_i && first_beat) begin
      requested_q <= 1'b0;
    end
  end

  // beats of the running stream
  // the beat flags are registered because the first-beat flag selects every recurrence input
  assign first_beat = first_q;
  assign last_beat  = last_q;

  // The first-beat flag is copied once per arm and once for the nco state, so
  // that no copy drives more than a few hundred selects. The keep attribute
  // stops synthesis from merging the copies back into one flop.
  logic [NumArms-1:0] first_arm;
  logic               first_state;

  for (genvar a = 0; a <= NumArms; a++) begin : g_first_copy
    logic copy_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q <= 1'b1;
      end else if (ring_valid_i) begin
        copy_q <= last_q;
      end
    end

    if (a < NumArms) begin : g_arm
      assign first_arm[a] = copy_q;
    end else begin : g_state
      assign first_state = copy_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      first_q <= 1'b1;
      last_q <= 1'b0;
      streams_q <= '0;
      inflight_q <= '0;
    end else begin
      if (ring_valid_i) begin
        beat_q  <= beat_q + 1'b1;
        first_q <= last_q;
        last_q  <= (beat_q == beat_t'(VisitBeats - 2));
      end
      streams_q  <= streams_q + 2'(request_fire) - 2'(ring_valid_i && last_beat);
      inflight_q <= inflight_q + InflightW'(request_fire) - InflightW'(fin_valid_q);
    end
  end

  hwk_corr_nco u_nco (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lfsr_poly_i      (lfsr_poly_i),
      .beat_i           (ring_valid_i),
      .first_i          (first_beat),
      .first_state_i    (first_state),
      .first_arm_i      (first_arm),
      .last_i           (last_beat),
      .beat_idx_i       (beat_q),
      .duo_i            (ring_data_i),
      .setup_param_i    (setup_param),
      .setup_state_i    (setup_state),
      .lane_valid_o     (lane_valid),
      .lane_first_o     (lane_first),
      .lane_last_o      (lane_last),
      .lane_beat_o      (lane_beat),
      .lane_duo_o       (lane_duo),
      .lane_phase_o     (lane_phase),
      .lane_replica_o   (lane_replica),
      .lane_after_o     (lane_after),
      .end_valid_o      (end_valid),
      .end_param_o      (end_param),
      .end_state_o      (end_state),
      .end_dumped_o     (end_dumped),
      .end_dump_offset_o(end_dump_offset),
      .end_dump_period_o(end_dump_period),
      .latch_valid_o    (latch_valid_o),
      .latch_o          (latch_o)
  );

  hwk_corr_datapath u_datapath (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lane_valid_i  (lane_valid),
      .lane_first_i  (lane_first),
      .lane_last_i   (lane_last),
      .lane_beat_i   (lane_beat),
      .lane_duo_i    (lane_duo),
      .lane_phase_i  (lane_phase),
      .lane_replica_i(lane_replica),
      .lane_after_i  (lane_after),
      .sums_valid_o  (sums_valid),
      .sums_o        (sums)
  );

  // the dump takes the context sums and the part before it, the context keeps the rest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q <= 1'b0;
    end else begin
      fin_valid_q <= sums_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sums_valid) begin
      for (int unsigned a = 0; a < NumArms; a++) begin
        for (int unsigned s = 0; s < NumSlots; s++) begin
          fin_sum_q[a][s].i  <= end_param.acc[a][s].i + AccW'(sums[0][a][s][0]);
          fin_sum_q[a][s].q  <= end_param.acc[a][s].q + AccW'(sums[0][a][s][1]);
          fin_rest_q[a][s].i <= AccW'(sums[1][a][s][0]);
          fin_rest_q[a][s].q <= AccW'(sums[1][a][s][1]);
        end
      end
      fin_int_q <= end_state.carr_lag + 32'(end_state.carr_carry);
    end
  end

  // write-back in the correlator layout
  always_comb begin
    wb_d = '0;
    wb_d.chan = end_param.chan;
    wb_d.gen = end_param.gen;
    wb_d.block = end_param.block;
    wb_d.dumped = end_dumped;
    wb_d.dyn.fresh = 1'b0;
    wb_d.dyn.nco.carr_int = fin_int_q;
    wb_d.dyn.nco.carr_frac = end_state.carr_frac;
    wb_d.dyn.nco.aid_rem = end_state.rem_cur;
    wb_d.dyn.nco.code_period = end_state.code_period;
    wb_d.dyn.nco.code_chip = end_state.code_chip;
    wb_d.dyn.nco.code_frac = end_state.code_frac;
    wb_d.dyn.code_gen[GenBaseA+:LfsrW] = end_state.base.state_a;
    wb_d.dyn.code_gen[GenBaseB+:LfsrW] = end_state.base.state_b;
    for (int unsigned a = 0; a < NumArms; a++) begin
      if (search_slot(a) < NumSearchArms) begin
        wb_d.dyn.code_gen[GenSearch+search_slot(a)*LfsrW+:LfsrW] = end_param.search ?
            end_state.arm[a].pos.state_b : end_state.arm[ArmPrompt].pos.state_b;
      end
    end
    wb_d.dyn.code_gen[GenEpochFlag] = end_state.epoch_pend;
    wb_d.dyn.acc = end_dumped ? fin_rest_q : fin_sum_q;
  end

  assign wb_push = fin_valid_q;

  hwk_fifo_sync #(
      .Width($bits(writeback_t)),
      .Depth(WbDepth)
  ) u_wb_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wb_push),
      .in_ready_o (wb_ready),
      .in_data_i  (wb_d),
      .out_valid_o(wb_valid_o),
      .out_ready_i(wb_ready_i),
      .out_data_o (wb_o),
      .count_o    (wb_count)
  );

  // dump and epoch entries in sample order, the dump first on a tie
  always_comb begin
    entries_planned = 2'(end_dumped) + 2'(end_param.epoch_valid);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_pending_q <= '0;
    end else if (fin_valid_q) begin
      push_pending_q <= (entries_planned == 2'd2) ? 2'b11 : ((entries_planned == 2'd1) ? 2'b01 : 2'b00);
    end else if (entry_push && !marker_push) begin
      push_pending_q <= {1'b0, push_pending_q[1]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (fin_valid_q) begin
      be_entry_t dump_entry;
      be_entry_t epoch_entry;
      dump_entry = '{
          kind: EntryDump,
          chan: end_param.chan,
          gen: end_param.gen,
          block: end_param.block,
          offset: end_dump_offset,
          period: end_dump_period
      };
      epoch_entry = '{
          kind: EntryEpoch,
          chan: end_param.chan,
          gen: end_param.gen,
          block: end_param.block,
          offset: end_param.epoch_offset,
          period: '0
      };
      push_acc_q <= fin_sum_q;
      if (end_dumped && end_param.epoch_valid) begin
        if (end_dump_offset <= end_param.epoch_offset) begin
          push_entry_q <= {epoch_entry, dump_entry};
        end else begin
          push_entry_q <= {dump_entry, epoch_entry};
        end
      end else if (end_dumped) begin
        push_entry_q <= {epoch_entry, dump_entry};
      end else begin
        push_entry_q <= {dump_entry, epoch_entry};
      end
    end else if (entry_push && !marker_push) begin
      push_entry_q[0] <= push_entry_q[1];
    end
  end

  assign marker_push = marker_count_q != '0 && marker_wait_q[0] == '0 && !fin_valid_q && push_pending_q == '0
                    && entry_ready;
  assign entry_push = marker_push || push_pending_q[0];
  assign entry_push_data = marker_push ? marker_entry_q[0] : push_entry_q[0];

  hwk_fifo_sync #(
      .Width(EntryW),
      .Depth(EntryDepth)
  ) u_entry_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (entry_push),
      .in_ready_o (entry_ready),
      .in_data_i  (entry_push_data),
      .out_valid_o(be_valid_o),
      .out_ready_i(be_ready_i),
      .out_data_o (entry_pop_data),
      .count_o    (entry_count)
  );

  assign be_entry_o = be_entry_t'(entry_pop_data);

  // other entries carry zero sums, so the payload holds still while the sum queue fills
  assign be_acc_o = (be_entry_o.kind == EntryDump) ? acc_t'(acc_pop_data) : acc_t'('0);

  // dump sums wait beside the entries, one per visit at most
  assign acc_push = entry_push && !marker_push && push_entry_q[0].kind == EntryDump;
  assign acc_pop = be_valid_o && be_ready_i && be_entry_o.kind == EntryDump;

  hwk_fifo_sync #(
      .Width($bits(acc_t)),
      .Depth(AccDepth)
  ) u_acc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (acc_push),
      .in_ready_o (acc_ready),
      .in_data_i  ($bits(acc_t)'(push_acc_q)),
      .out_valid_o(acc_valid),
      .out_ready_i(acc_pop),
      .out_data_o (acc_pop_data),
      .count_o    (acc_count)
  );

  // reservations taken at the ring request and returned as the entries are queued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_reserved_q <= '0;
      acc_reserved_q <= '0;
      wb_reserved_q <= '0;
    end else begin
      entry_reserved_q <= entry_reserved_q
          + (request_fire ? (EntryCountW + 1)'(EntriesPerVisit) : '0)
          - (fin_valid_q ? (EntryCountW + 1)'(EntriesPerVisit) - (EntryCountW + 1)'(entries_planned) : '0)
          - (EntryCountW + 1)'(entry_push && !marker_push);
      acc_reserved_q <= acc_reserved_q + (AccCountW + 1)'(request_fire)
          - (AccCountW + 1)'(fin_valid_q && !end_dumped) - (AccCountW + 1)'(acc_push);
      wb_reserved_q <= wb_reserved_q + (WbCountW + 1)'(request_fire) - (WbCountW + 1)'(wb_push);
    end
  end

  // handshakes and queues
  `HWK_ASSERT(ring_expected_a, ring_valid_i |-> streams_q != '0, clk_i, rst_ni)
  `HWK_ASSERT(entry_room_a, entry_push |-> entry_ready, clk_i, rst_ni)
  `HWK_ASSERT(wb_room_a, wb_push |-> wb_ready, clk_i, rst_ni)
  `HWK_ASSERT(ring_req_hold_a, ring_req_valid_o && !ring_req_ready_i |=> ring_req_valid_o && $stable
                               (ring_req_o), clk_i, rst_ni)
  `HWK_ASSERT(be_hold_a, be_valid_o && !be_ready_i |=> be_valid_o && $stable(be_entry_o) && $stable
                         (be_acc_o), clk_i, rst_ni)
  `HWK_ASSERT(wb_hold_a, wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_o), clk_i, rst_ni)
  `HWK_ASSERT(one_stream_ahead_a, request_fire |-> streams_q <= 2'd1, clk_i, rst_ni)
  `HWK_ASSERT(end_before_sums_a, sums_valid |-> $past(end_valid, 9), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ring_valid_known_a, ring_valid_i, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(visit_valid_known_a, visit_valid_i, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(out_valid_known_a, {ring_req_valid_o, wb_valid_o, be_valid_o, latch_valid_o},
                    clk_i, rst_ni)

  `HWK_ASSERT(first_copies_a, first_arm == {NumArms{first_q}} && first_state == first_q, clk_i,
              rst_ni)
  `HWK_ASSERT(beat_flags_a,
              first_q == (beat_q == '0) && last_q == (beat_q == beat_t'(VisitBeats - 1)), clk_i,
              rst_ni)

  `HWK_ASSERT(marker_not_overtaken_a,
              fin_valid_q |-> marker_count_q == '0 || marker_wait_q[0] != '0, clk_i, rst_ni)

  `HWK_ASSERT(acc_room_a, acc_push |-> acc_ready, clk_i, rst_ni)
  `HWK_ASSERT(acc_beside_dump_a, be_valid_o && be_entry_o.kind == EntryDump |-> acc_valid, clk_i,
              rst_ni)

endmodule
