`include "hwk_assert.svh"

module hwk_corr_merge
  import hwk_pkg::*;
  import hwk_corr_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             visit_valid_i,
    input  logic                                             visit_ready_i,
    input  visit_t                                           visit_i,
    input  logic                                             ring_req_valid_i,
    input  logic                                             ring_req_ready_i,
    input  visit_end_t                                       end_i,
    input  logic                                             sums_valid_i,
    input  part_t      [1:0][NumArms-1:0][NumSlots-1:0][1:0] sums_i,
    output logic                                             wb_valid_o,
    input  logic                                             wb_ready_i,
    output writeback_t                                       wb_o,
    output logic                                             be_valid_o,
    input  logic                                             be_ready_i,
    output be_entry_t                                        be_entry_o,
    output acc_t                                             be_acc_o,
    output logic       [1:0]                                 entry_free_o,
    output logic       [1:0]                                 acc_free_o,
    output logic                                             wb_free_o,
    output logic                                             marker_done_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // each queue is a fifo and an output register, so the depths are one below the queue sizes
  localparam int unsigned EntryDepth = EntryQueue - 1;
  localparam int unsigned AccDepth = AccQueue - 1;
  localparam int unsigned WbDepth = WbQueue - 1;
  localparam int unsigned EntryW = $bits(be_entry_t);
  localparam int unsigned InflightW = 3;
  localparam int unsigned WbCountW = $clog2(WbDepth + 1);
  localparam int unsigned EntryCountW = $clog2(EntryDepth + 1);
  localparam int unsigned AccCountW = $clog2(AccDepth + 1);

  logic                                                                    accept;
  logic                                                                    request_fire;

  // port registers
  logic                                                                    accept_q;
  logic                                                                    request_fire_q;
  logic                                                                    marker_q;
  channel_t                                                                marker_chan_q;
  generation_t                                                             marker_gen_q;
  block_t                                                                  marker_block_q;
  logic                                                                    sums_valid_q;
  part_t        [                   1:0][  NumArms-1:0][NumSlots-1:0][1:0] sums_q;
  visit_end_t                                                              end_q;
  logic         [         InflightW-1:0]                                   inflight_q;

  // markers
  logic         [                   1:0]                                   marker_count_q;
  be_entry_t    [                   1:0]                                   marker_entry_q;
  be_entry_t    [                   1:0]                                   marker_entry_d;
  logic         [                   1:0][InflightW-1:0]                    marker_wait_q;
  logic         [                   1:0][InflightW-1:0]                    marker_wait_d;
  logic                                                                    marker_push;

  // finish
  logic                                                                    fin_valid_q;
  acc_t                                                                    fin_sum_q;
  acc_t                                                                    fin_rest_q;
  cycle_count_t                                                            fin_int_q;
  writeback_t                                                              wb_d;
  logic         [                   1:0]                                   entries_planned;

  // queues
  logic         [                   1:0]                                   push_pending_q;
  be_entry_t    [                   1:0]                                   push_entry_q;
  logic                                                                    entry_push;
  logic                                                                    entry_ready;
  logic         [            EntryW-1:0]                                   entry_push_data;
  logic                                                                    entry_valid;
  logic         [            EntryW-1:0]                                   entry_pop_data;
  be_entry_t                                                               entry_head;
  logic                                                                    entry_pop;
  logic                                                                    acc_push;
  logic                                                                    acc_ready;
  logic                                                                    acc_valid;
  logic         [      $bits(acc_t)-1:0]                                   acc_pop_data;
  logic                                                                    acc_pop;
  logic                                                                    wb_push;
  logic                                                                    wb_ready;
  logic                                                                    wb_head_valid;
  logic         [$bits(writeback_t)-1:0]                                   wb_head;
  logic                                                                    wb_pop;
  logic         [          WbCountW-1:0]                                   wb_count;
  logic         [       EntryCountW-1:0]                                   entry_count;
  logic         [         AccCountW-1:0]                                   acc_count;
  logic                                                                    be_load;
  logic                                                                    be_fire;
  logic                                                                    wb_fire;

  // Every input but the two ready inputs of the output registers is taken through a register
  // before any logic, so the whole part runs one cycle behind its ports and the markers still
  // count the same visits ahead of them.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      request_fire_q <= 1'b0;
      marker_q <= 1'b0;
      marker_chan_q <= '0;
      marker_gen_q <= '0;
      marker_block_q <= '0;
      sums_valid_q <= 1'b0;
    end else begin
      accept_q <= visit_valid_i && visit_ready_i;
      request_fire_q <= ring_req_valid_i && ring_req_ready_i;
      marker_q <= visit_i.marker;
      marker_chan_q <= visit_i.chan;
      marker_gen_q <= visit_i.ctl.gen;
      marker_block_q <= visit_i.block;
      sums_valid_q <= sums_valid_i;
    end
  end

  // loaded on every cycle to keep sums_valid_i off a wide enable
  always_ff @(posedge clk_i) begin
    sums_q <= sums_i;
    end_q  <= end_i;
  end

  assign accept = accept_q;
  assign request_fire = request_fire_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(request_fire) - InflightW'(fin_valid_q);
    end
  end

  // markers wait in a two-entry queue while later visits go ahead, each with the count of
  // earlier visits still to finish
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
    if (accept && marker_q) begin
      marker_entry_d[marker_count_q-2'(marker_push)] = '{
          kind: EntryMarker,
          chan: marker_chan_q,
          gen: marker_gen_q,
          block: marker_block_q,
          offset: '0,
          period: '0
      };
      marker_wait_d[marker_count_q-2'(marker_push)] = inflight_q - InflightW'(fin_valid_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      marker_count_q <= '0;
      marker_entry_q <= '0;
      marker_wait_q  <= '0;
    end else begin
      marker_count_q <= marker_count_q + 2'(accept && marker_q) - 2'(marker_push);
      marker_entry_q <= marker_entry_d;
      marker_wait_q  <= marker_wait_d;
    end
  end

  // the dump takes the context sums and the part before it, the context keeps the rest
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_q <= 1'b0;
    end else begin
      fin_valid_q <= sums_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sums_valid_q) begin
      for (int unsigned a = 0; a < NumArms; a++) begin
        for (int unsigned s = 0; s < NumSlots; s++) begin
          fin_sum_q[a][s].i  <= end_q.acc[a][s].i + AccW'(sums_q[0][a][s][0]);
          fin_sum_q[a][s].q  <= end_q.acc[a][s].q + AccW'(sums_q[0][a][s][1]);
          fin_rest_q[a][s].i <= AccW'(sums_q[1][a][s][0]);
          fin_rest_q[a][s].q <= AccW'(sums_q[1][a][s][1]);
        end
      end
      fin_int_q <= end_q.carr_lag + 32'(end_q.carr_carry);
    end
  end

  // write-back in the correlator layout
  always_comb begin
    wb_d = '0;
    wb_d.chan = end_q.chan;
    wb_d.gen = end_q.gen;
    wb_d.block = end_q.block;
    wb_d.dumped = end_q.dumped;
    wb_d.dyn.fresh = 1'b0;
    wb_d.dyn.nco.carr_int = fin_int_q;
    wb_d.dyn.nco.carr_frac = end_q.carr_frac;
    wb_d.dyn.nco.aid_rem = end_q.rem_cur;
    wb_d.dyn.nco.code_period = end_q.code_period;
    wb_d.dyn.nco.code_chip = end_q.code_chip;
    wb_d.dyn.nco.code_frac = end_q.code_frac;
    wb_d.dyn.code_gen[GenBaseA+:LfsrW] = end_q.base_a;
    wb_d.dyn.code_gen[GenBaseB+:LfsrW] = end_q.base_b;
    wb_d.dyn.code_gen[GenSearch+:NumSearchArms*LfsrW] = end_q.search_b;
    wb_d.dyn.code_gen[GenEpochFlag] = end_q.epoch_pend;
    wb_d.dyn.acc = end_q.dumped ? fin_rest_q : fin_sum_q;
  end

  assign wb_push = fin_valid_q;

  hwk_fifo_sync #(
      .Width($bits(writeback_t)),
      .Depth(WbDepth)
  ) u_wb_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (wb_push),
      .in_ready_o (wb_ready),
      .in_data_i  (wb_d),
      .out_valid_o(wb_head_valid),
      .out_ready_i(wb_pop),
      .out_data_o (wb_head),
      .count_o    (wb_count)
  );

  // write-back output register
  assign wb_fire = wb_valid_o && wb_ready_i;
  assign wb_pop  = wb_head_valid && (!wb_valid_o || wb_ready_i);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_o <= 1'b0;
    end else if (!wb_valid_o || wb_ready_i) begin
      wb_valid_o <= wb_head_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_pop) begin
      wb_o <= writeback_t'(wb_head);
    end
  end

  // dump and epoch entries in sample order, the dump first on a tie
  assign entries_planned = 2'(end_q.dumped) + 2'(end_q.epoch_valid);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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
          chan: end_q.chan,
          gen: end_q.gen,
          block: end_q.block,
          offset: end_q.dump_offset,
          period: end_q.dump_period
      };
      epoch_entry = '{
          kind: EntryEpoch,
          chan: end_q.chan,
          gen: end_q.gen,
          block: end_q.block,
          offset: end_q.epoch_offset,
          period: '0
      };
      if (end_q.dumped && end_q.epoch_valid) begin
        if (end_q.dump_offset <= end_q.epoch_offset) begin
          push_entry_q <= {epoch_entry, dump_entry};
        end else begin
          push_entry_q <= {dump_entry, epoch_entry};
        end
      end else if (end_q.dumped) begin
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
      .rst_ni     (rst_n),
      .in_valid_i (entry_push),
      .in_ready_o (entry_ready),
      .in_data_i  (entry_push_data),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_pop),
      .out_data_o (entry_pop_data),
      .count_o    (entry_count)
  );

  assign entry_head = be_entry_t'(entry_pop_data);

  // dump sums wait beside the entries, one per visit at most, and are queued at the finish
  assign acc_push   = fin_valid_q && end_q.dumped;

  hwk_fifo_sync #(
      .Width($bits(acc_t)),
      .Depth(AccDepth)
  ) u_acc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (acc_push),
      .in_ready_o (acc_ready),
      .in_data_i  ($bits(acc_t)'(fin_sum_q)),
      .out_valid_o(acc_valid),
      .out_ready_i(acc_pop),
      .out_data_o (acc_pop_data),
      .count_o    (acc_count)
  );

  // entry output register, which takes the dump sum with a dump entry and zero sums otherwise
  assign be_fire   = be_valid_o && be_ready_i;
  assign be_load   = !be_valid_o || be_ready_i;
  assign entry_pop = entry_valid && be_load;
  assign acc_pop   = entry_pop && entry_head.kind == EntryDump;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      be_valid_o <= 1'b0;
    end else if (be_load) begin
      be_valid_o <= entry_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_pop) begin
      be_entry_o <= entry_head;
      be_acc_o   <= (entry_head.kind == EntryDump) ? acc_t'(acc_pop_data) : acc_t'('0);
    end
  end

  // queue room handed back to the request side one cycle after it frees
  // A dump sum frees its room when it moves into the output register beside its entry.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      entry_free_o  <= '0;
      acc_free_o    <= '0;
      wb_free_o     <= 1'b0;
      marker_done_o <= 1'b0;
    end else begin
      entry_free_o <= 2'(be_fire) + (fin_valid_q ? 2'd2 - entries_planned : 2'd0);
      acc_free_o <= 2'(acc_pop) + 2'(fin_valid_q && !end_q.dumped);
      wb_free_o <= wb_fire;
      marker_done_o <= marker_push;
    end
  end

  `HWK_ASSERT(entry_room_a, entry_push |-> entry_ready, clk_i, rst_ni)
  `HWK_ASSERT(wb_room_a, wb_push |-> wb_ready, clk_i, rst_ni)
  `HWK_ASSERT(acc_room_a, acc_push |-> acc_ready, clk_i, rst_ni)
  `HWK_ASSERT(acc_beside_dump_a, entry_valid && entry_head.kind == EntryDump |-> acc_valid, clk_i,
              rst_ni)
  `HWK_ASSERT(be_hold_a, be_valid_o && !be_ready_i |=> be_valid_o && $stable(be_entry_o) && $stable
                         (be_acc_o), clk_i, rst_ni)
  `HWK_ASSERT(wb_hold_a, wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_o), clk_i, rst_ni)
  `HWK_ASSERT(marker_not_overtaken_a,
              fin_valid_q |-> marker_count_q == '0 || marker_wait_q[0] != '0, clk_i, rst_ni)
  `HWK_ASSERT(marker_room_a, accept && marker_q |-> marker_count_q != 2'd2 || marker_push, clk_i,
              rst_ni)
  `HWK_ASSERT(
      queue_sizes_a,
      32'(entry_count) + 32'(be_valid_o) <= EntryQueue && 32'(acc_count) + 32'(be_valid_o) <= AccQueue && 32'(wb_count) + 32'(wb_valid_o) <= WbQueue,
      clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(out_valid_known_a, {wb_valid_o, be_valid_o}, clk_i, rst_ni)

endmodule
