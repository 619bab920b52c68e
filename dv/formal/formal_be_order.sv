module formal_be_order
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_lock_pkg::*;
  import hwk_be_pkg::*;
#(
    parameter int unsigned Depth    = 4,
    parameter int unsigned Markers  = 2,
    parameter int unsigned Channels = 2,
    parameter int unsigned Spacing  = 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                be_valid_i,
    input be_entry_t           be_entry_i,
    input acc_t                be_acc_i,
    input logic                allow_i,
    input logic                stale_i,
    input logic                dump_hold_i,
    input logic                dump_l2_i,
    input logic                dump_aided_i,
    input logic                track_i,
    input dump_ctx_t           issue_free_i,
    input dump_ctx_t           retire_free_i,
    input chan_cfg_t           partner_free_i,
    input loop_result_t        result_free_i,
    input ho_out_t             ho_i,
    input logic                op_ready_i,
    input logic                op_done_i,
    input logic                split_out_valid_i,
    input logic signed  [32:0] split_quot_i,
    input aid_rem_t            split_rem_i
);

  localparam int unsigned RobSlots = 4;
  localparam int unsigned SeqW = 4;
  localparam int unsigned Slots = 2 ** SeqW;
  localparam int unsigned TagW = 4;
  localparam int unsigned DumpW = 3;
  localparam int unsigned DumpSlots = 2 ** DumpW;
  localparam int unsigned OpsW = 4;
  localparam int unsigned WaitW = 3;
  localparam int unsigned ChanW = $clog2(Channels);

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // entries carry their arrival number and their number within the channel in the generation
  logic [SeqW-1:0] in_seq_q;
  logic [TagW-1:0] chan_in_q[Channels];
  logic [TagW-1:0] in_tag;
  be_entry_t entry_in;

  function automatic logic [ChanW-1:0] lane(channel_t chan);
    return chan[ChanW-1:0];
  endfunction

  assign in_tag = chan_in_q[lane(be_entry_i.chan)];

  always_comb begin
    entry_in     = be_entry_i;
    entry_in.gen = {in_seq_q, in_tag};
  end

  // queue
  logic be_ready;
  logic dispatch_allow;
  logic dispatch;
  logic dispatch_dump;
  channel_t dispatch_chan;
  logic entry_valid;
  queue_word_t entry;
  dump_tag_t entry_tag;
  acc_t entry_acc;
  logic marker_pop;
  block_t marker_block;
  logic busy;
  logic [RobCountW-1:0] rob_count;
  logic state_we;

  assign dispatch_allow = allow_i && !state_we && (32'(rob_count) + 32'(entry_valid) < RobSlots);

  hwk_be_queue #(
      .Depth   (Depth),
      .Markers (Markers),
      .Channels(Channels),
      .Spacing (Spacing)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .be_valid_i      (be_valid_i),
      .be_ready_o      (be_ready),
      .be_entry_i      (entry_in),
      .be_acc_i        (be_acc_i),
      .dispatch_allow_i(dispatch_allow),
      .dispatch_o      (dispatch),
      .dispatch_dump_o (dispatch_dump),
      .dispatch_chan_o (dispatch_chan),
      .entry_valid_o   (entry_valid),
      .entry_o         (entry),
      .entry_tag_o     (entry_tag),
      .entry_acc_o     (entry_acc),
      .marker_pop_i    (marker_pop),
      .marker_block_o  (marker_block),
      .busy_o          (busy)
  );

  // reorder buffer, as in the back end
  rob_entry_t rob_in;
  logic rob_in_ready;
  logic rob_valid;
  logic rob_pop;
  rob_entry_t rob_head;

  assign rob_in = '{kind: entry.kind, chan: entry.chan, gen: entry.gen, stale: stale_i};

  hwk_fifo_sync #(
      .Width($bits(rob_entry_t)),
      .Depth(RobSlots)
  ) u_rob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (entry_valid),
      .in_ready_o (rob_in_ready),
      .in_data_i  (rob_in),
      .out_valid_o(rob_valid),
      .out_ready_i(rob_pop),
      .out_data_o (rob_head),
      .count_o    (rob_count)
  );

  // dumps that are not stale, numbered in reorder-buffer order: arrived, with results, issued
  // and retired
  logic new_dump;
  logic [DumpW-1:0] dump_in_q;
  logic [DumpW-1:0] tracked_q;
  logic [DumpW-1:0] issued_q;
  logic [DumpW-1:0] retired_q;
  channel_t [DumpSlots-1:0] dump_chan_q;
  logic [DumpSlots-1:0][TagW-1:0] dump_tag_q;
  logic [DumpSlots-1:0] hold_q;
  logic [DumpSlots-1:0] l2_q;
  logic [DumpSlots-1:0] aided_q;

  assign new_dump = entry_valid && (entry.kind == EntryDump) && !stale_i;

  function automatic accel_t result_id(channel_t chan, logic [TagW-1:0] tag);
    return accel_t'({chan, tag});
  endfunction

  // completion stage
  dump_ctx_t issue_ctx;
  dump_ctx_t retire_ctx;
  chan_cfg_t partner_cfg;
  loop_result_t result;
  logic result_valid;
  logic token;
  logic marker;
  logic release_now;
  logic issue_pop;
  logic pop;
  channel_t partner;
  logic op_valid;
  ctl_op_t op;
  logic split_valid;
  channel_t state_addr;
  loop_state_t state_wdata;
  logic idle;

  assign result_valid = (issued_q != tracked_q);

  always_comb begin
    issue_ctx          = issue_free_i;
    issue_ctx.chan     = dump_chan_q[issued_q];
    issue_ctx.hold     = hold_q[issued_q];
    issue_ctx.l2       = l2_q[issued_q];
    retire_ctx         = retire_free_i;
    retire_ctx.chan    = dump_chan_q[retired_q];
    retire_ctx.hold    = hold_q[retired_q];
    partner_cfg        = partner_free_i;
    partner_cfg.active = aided_q[issued_q];
    partner_cfg.aid_on = aided_q[issued_q];
    result             = result_free_i;
    result.accel       = result_id(dump_chan_q[issued_q], dump_tag_q[issued_q]);
  end

  hwk_be_done u_done (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rob_valid_i      (rob_valid),
      .rob_head_i       (rob_head),
      .rob_pop_o        (rob_pop),
      .token_o          (token),
      .marker_o         (marker),
      .release_o        (release_now),
      .issue_ctx_i      (issue_ctx),
      .result_valid_i   (result_valid),
      .result_i         (result),
      .ho_i             (ho_i),
      .issue_pop_o      (issue_pop),
      .retire_ctx_i     (retire_ctx),
      .pop_o            (pop),
      .partner_o        (partner),
      .partner_cfg_i    (partner_cfg),
      .inst_op_valid_i  (1'b0),
      .op_valid_o       (op_valid),
      .op_ready_i       (op_ready_i),
      .op_o             (op),
      .op_done_i        (op_done_i),
      .split_valid_o    (split_valid),
      .split_out_valid_i(split_out_valid_i),
      .split_quot_i     (split_quot_i),
      .split_rem_i      (split_rem_i),
      .state_we_o       (state_we),
      .state_addr_o     (state_addr),
      .state_wdata_o    (state_wdata),
      .idle_o           (idle)
  );

  assign marker_pop = marker;

  logic unused;

  assign unused = ^{dispatch_dump, entry_tag, entry_acc, marker_block, busy, token, release_now,
                    partner, op, state_addr, idle};

  // scoreboard by arrival number
  logic push;
  logic push_dump;
  logic push_marker;
  logic rob_dump;
  logic [SeqW-1:0] out_seq_q;
  logic [SeqW-1:0] done_seq_q;
  logic [TagW-1:0] chan_out_q[Channels];
  logic [TagW-1:0] chan_done_q[Channels];
  be_entry_kind_e [Slots-1:0] kind_q;
  channel_t [Slots-1:0] chan_q;
  logic [Slots-1:0][TagW-1:0] tag_q;
  logic [Slots-1:0] stale_q;
  logic [Channels-1:0] dump_held_q;
  logic [SeqW-1:0] dump_seq_q[Channels];
  logic [SeqW-1:0] marker_in_q;
  logic [SeqW-1:0] marker_out_q;
  logic [SeqW-1:0] held;
  logic [SeqW-1:0] queued;
  logic [SeqW-1:0] in_rob;
  logic [SeqW-1:0] head_seq;
  logic rob_head_dump;

  assign push = be_valid_i && be_ready;
  assign push_dump = push && (be_entry_i.kind == EntryDump);
  assign push_marker = push && (be_entry_i.kind == EntryMarker);
  assign held = in_seq_q - done_seq_q;
  assign queued = in_seq_q - out_seq_q;
  assign in_rob = out_seq_q - done_seq_q;
  assign head_seq = out_seq_q + SeqW'(entry_valid);
  assign rob_head_dump = rob_head.kind == EntryDump;

  // channel numbers carried out of the queue and the completion stage, and the numbers due
  logic [TagW-1:0] entry_tag_in;
  logic [TagW-1:0] entry_tag_due;
  logic [TagW-1:0] head_tag;
  logic [TagW-1:0] head_tag_due;

  assign entry_tag_in = entry.gen[TagW-1:0];
  assign entry_tag_due = chan_out_q[lane(entry.chan)];
  assign head_tag = rob_head.gen[TagW-1:0];
  assign head_tag_due = chan_done_q[lane(rob_head.chan)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q     <= '0;
      out_seq_q    <= '0;
      done_seq_q   <= '0;
      dump_held_q  <= '0;
      marker_in_q  <= '0;
      marker_out_q <= '0;
      dump_in_q    <= '0;
      tracked_q    <= '0;
      issued_q     <= '0;
      retired_q    <= '0;
      for (int c = 0; c < Channels; c++) begin
        chan_in_q[c]   <= '0;
        chan_out_q[c]  <= '0;
        chan_done_q[c] <= '0;
      end
    end else begin
      if (push) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      if (push && (be_entry_i.kind != EntryMarker)) begin
        chan_in_q[lane(be_entry_i.chan)] <= in_tag + 1'b1;
      end
      if (entry_valid) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
      if (entry_valid && (entry.kind != EntryMarker)) begin
        chan_out_q[lane(entry.chan)] <= chan_out_q[lane(entry.chan)] + 1'b1;
      end
      if (rob_pop) begin
        done_seq_q <= done_seq_q + 1'b1;
      end
      if (rob_pop && (rob_head.kind != EntryMarker)) begin
        chan_done_q[lane(rob_head.chan)] <= chan_done_q[lane(rob_head.chan)] + 1'b1;
      end
      if (push_marker) begin
        marker_in_q <= marker_in_q + 1'b1;
      end
      if (marker_pop) begin
        marker_out_q <= marker_out_q + 1'b1;
      end
      for (int c = 0; c < Channels; c++) begin
        if (rob_pop && rob_head_dump && (32'(rob_head.chan) == c)) begin
          dump_held_q[c] <= 1'b0;
        end
        if (push_dump && (32'(be_entry_i.chan) == c)) begin
          dump_held_q[c] <= 1'b1;
        end
      end
      if (new_dump) begin
        dump_in_q <= dump_in_q + 1'b1;
      end
      if (track_i && (tracked_q != dump_in_q)) begin
        tracked_q <= tracked_q + 1'b1;
      end
      if (issue_pop) begin
        issued_q <= issued_q + 1'b1;
      end
      if (pop) begin
        retired_q <= retired_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      kind_q[in_seq_q] <= be_entry_i.kind;
      chan_q[in_seq_q] <= be_entry_i.chan;
      tag_q[in_seq_q]  <= in_tag;
    end
    if (push_dump) begin
      dump_seq_q[lane(be_entry_i.chan)] <= in_seq_q;
    end
    if (entry_valid) begin
      stale_q[out_seq_q] <= stale_i;
    end
    if (new_dump) begin
      dump_chan_q[dump_in_q] <= entry.chan;
      dump_tag_q[dump_in_q]  <= entry.gen[TagW-1:0];
      hold_q[dump_in_q]      <= dump_hold_i;
      l2_q[dump_in_q]        <= dump_l2_i;
      aided_q[dump_in_q]     <= dump_aided_i;
    end
  end

  // control-context engine and splitter
  logic [OpsW-1:0] ops_taken_q;
  logic [OpsW-1:0] ops_done_q;
  logic [OpsW-1:0] ops_owed_q;
  logic split_busy_q;
  logic op_accept;
  logic [1:0] ops_needed;

  function automatic logic [1:0] need(logic [DumpW-1:0] dump);
    return hold_q[dump] ? 2'd0 : (!l2_q[dump] && aided_q[dump]) ? 2'd2 : 2'd1;
  endfunction

  assign op_accept  = op_valid && op_ready_i;
  assign ops_needed = need(retired_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ops_taken_q  <= '0;
      ops_done_q   <= '0;
      ops_owed_q   <= '0;
      split_busy_q <= 1'b0;
    end else begin
      ops_taken_q <= ops_taken_q + OpsW'(op_accept);
      ops_done_q  <= ops_done_q + OpsW'(op_done_i);
      if (pop) begin
        ops_owed_q <= ops_owed_q + OpsW'(ops_needed);
      end
      if (split_valid) begin
        split_busy_q <= 1'b1;
      end else if (split_out_valid_i) begin
        split_busy_q <= 1'b0;
      end
    end
  end

  // cycles in which the queue holds an entry that it may dispatch and does not
  logic queue_has;
  logic waiting;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_dumps_q;

  assign queue_has = (queued != SeqW'(entry_valid));
  assign waiting   = queue_has && dispatch_allow && !dispatch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      wait_dumps_q <= '0;
    end else if (waiting) begin
      wait_q       <= wait_q + 1'b1;
      wait_dumps_q <= wait_dumps_q + WaitW'(push_dump);
    end else begin
      wait_q       <= '0;
      wait_dumps_q <= '0;
    end
  end

  // environment
  // A channel has one dump in the back end at most, from its arrival to its release. Markers
  // keep to the specification's rate. The control-context engine holds two updates and writes
  // them in the order it took them, the splitter answers each request once, and no install runs.
  always_comb begin
    assume (started_q || !rst_ni);
    assume (!be_valid_i || (32'(be_entry_i.chan) < Channels));
    assume (!be_valid_i || (be_entry_i.kind != 2'd3));
    assume (!(be_valid_i && (be_entry_i.kind == EntryDump)) || !dump_held_q[lane(be_entry_i.chan)]);
    assume (!(be_valid_i && (be_entry_i.kind == EntryMarker))
            || (32'(SeqW'(marker_in_q - marker_out_q)) < Markers));
    assume (!op_ready_i || (OpsW'(ops_taken_q - ops_done_q) < OpsW'(OpCredits)));
    assume (!op_done_i || (ops_taken_q != ops_done_q));
    assume (!split_out_valid_i || (split_busy_q && !split_valid));
  end

  always_comb begin
    if (rst_ni) begin
`ifdef DISPATCH
      // every entry leaves the queue once and in arrival order, its channel's entries in their own
      // order, and an entry that may be dispatched waits at most for the spacing and one arriving
      // dump per channel
      assert (32'(queued) <= Depth + 1);
      assert (!entry_valid || (queued != '0));
      assert (!entry_valid || (entry.gen[TagW+:SeqW] == out_seq_q));
      assert (!entry_valid || ((entry.kind == kind_q[out_seq_q]) && (entry.chan == chan_q[out_seq_q])));
      assert (!entry_valid || (entry.kind == EntryMarker) || (entry_tag_in == entry_tag_due));
      assert (!dispatch || ((queued != SeqW'(entry_valid)) && (dispatch_chan == chan_q[head_seq])));
      assert (32'(wait_q) <= Spacing - 1 + Channels);
`endif
`ifdef COMPLETE
      // every entry leaves the completion stage once and in arrival order, each channel's in its
      // own order, a dump that is not stale only through its retirement, and the loop state
      // written at a retirement carries the results of that dump
      assert (32'(held) <= Depth + 1 + RobSlots);
      assert (!entry_valid || rob_in_ready);
      assert (!rob_pop || (in_rob != '0));
      assert (!rob_pop || (rob_head.gen[TagW+:SeqW] == done_seq_q));
      assert (!rob_pop || ((rob_head.kind == kind_q[done_seq_q])
              && (rob_head.chan == chan_q[done_seq_q])));
      assert (!rob_pop || (rob_head.kind == EntryMarker) || (head_tag == head_tag_due));
      assert (!(rob_pop && rob_head_dump && !rob_head.stale) || pop);
      assert (!pop || (rob_head_dump && !rob_head.stale));
      assert (!pop || ((retire_ctx.chan == rob_head.chan) && (dump_tag_q[retired_q] == head_tag)));
      assert (!pop || retire_ctx.hold || (state_wdata.accel == result_id(rob_head.chan, head_tag)));
`endif
    end
  end

  // induction helpers
  localparam int unsigned RamDepth = Depth - 1;
  localparam int unsigned AccelLsb = 2 * WideW + 32;
  localparam int unsigned OpsLsb = AccelLsb + AccelW;
  localparam logic [1:0] IssuePartner = 2'd2;

  function automatic int unsigned wrap(int unsigned addr);
    return (addr >= RamDepth) ? addr - RamDepth : addr;
  endfunction

  function automatic logic same_entry(queue_word_t word, logic [SeqW-1:0] seq);
    return (word.gen == {seq, tag_q[seq]}) && (word.kind == kind_q[seq]) && (word.chan == chan_q[seq]);
  endfunction

  function automatic rob_entry_t expected_rob(logic [SeqW-1:0] seq);
    return '{kind: kind_q[seq], chan: chan_q[seq], gen: {seq, tag_q[seq]}, stale: stale_q[seq]};
  endfunction

  queue_word_t ram_word[RamDepth];
  rob_entry_t  rob_word[RobSlots];
  localparam int unsigned MaxHeld = Depth + 1 + RobSlots;

  logic [SeqW-1:0] slot[MaxHeld];
  logic [DumpW-1:0] dumps_before[RobSlots+1];
  logic [TagW-1:0] chan_count[MaxHeld+1][Channels];
  logic [SeqW-1:0] queue_dumps;
  logic [DumpW-1:0] issue_wait;
  logic [OpsW-1:0] owed_now;
  logic [1:0] issue_state;
  logic retire_rd;
  logic [1:0] retire_count;

  always_comb begin
    for (int k = 0; k < RamDepth; k++) begin
      ram_word[k] = u_queue.u_queue_ram.mem_q[wrap(32'(u_queue.read_addr_q)+k)];
    end
    for (int k = 0; k < RobSlots; k++) begin
      rob_word[k] = u_rob.mem_q[2'(u_rob.rd_ptr_q+2'(k))];
    end
    dumps_before[0] = retired_q;
    queue_dumps = '0;
    for (int c = 0; c < Channels; c++) begin
      chan_count[0][c] = chan_done_q[c];
    end
    for (int k = 0; k < MaxHeld; k++) begin
      slot[k] = done_seq_q + SeqW'(k);
      for (int c = 0; c < Channels; c++) begin
        chan_count[k+1][c] = chan_count[k][c] + TagW'((k < 32'(held))
            && (kind_q[slot[k]] != EntryMarker) && (32'(chan_q[slot[k]]) == c));
      end
      if ((k >= 32'(in_rob) + 32'(entry_valid)) && (k < 32'(held))
          && (kind_q[slot[k]] == EntryDump)) begin
        queue_dumps = queue_dumps + 1'b1;
      end
    end
    for (int k = 0; k < RobSlots; k++) begin
      dumps_before[k+1] = dumps_before[k] + DumpW'((k < 32'(in_rob))
          && (kind_q[slot[k]] == EntryDump) && !stale_q[slot[k]]);
    end
  end

  assign issue_wait = issued_q - retired_q;
  assign issue_state = u_done.issue_state_q;
  assign retire_rd = u_done.u_retire_fifo.rd_ptr_q;
  assign retire_count = u_done.u_retire_fifo.count_q;
  assign owed_now = ((issue_wait != '0) ? OpsW'(need(
      retired_q
  )) : '0) + ((issue_wait == DumpW'(2)) ? OpsW'(need(
      retired_q + 1'b1
  )) : '0) + ((issue_state == IssuePartner) ? OpsW'(1) : '0);

  always_comb begin
    if (rst_ni) begin
      // queue
      assert (32'(queued) == 32'(entry_valid) + 32'(u_queue.head_valid_q) + 32'(u_queue.stored_q));
      assert ((u_queue.stored_q == '0) || u_queue.head_valid_q);
      assert (32'(u_queue.read_addr_q) < RamDepth);
      assert (32'(u_queue.write_addr_q) == wrap(32'(u_queue.read_addr_q) + 32'(u_queue.stored_q)));
      assert (!entry_valid || same_entry(entry, out_seq_q));
      assert (!u_queue.head_valid_q || same_entry(u_queue.queue_head, head_seq));
      for (int k = 0; k < RamDepth; k++) begin
        assert ((k >= 32'(u_queue.stored_q)) ||
                same_entry(ram_word[k], head_seq + 1'b1 + SeqW'(k)));
      end
`ifdef DISPATCH
      assert (32'(u_queue.spacing_q) < Spacing);
      assert ((wait_q != '0) || (wait_dumps_q == '0));
      assert (32'(wait_q) + 32'(u_queue.spacing_q) <= Spacing - 1 + 32'(wait_dumps_q));
      assert ((wait_q == '0) || (!entry_valid && (32'(wait_dumps_q) <= 32'(queue_dumps))));
`endif

      // reorder buffer
      assert (32'(in_rob) <= RobSlots);
      assert (32'(rob_count) == 32'(in_rob));
      assert (u_rob.wr_ptr_q == 2'(u_rob.rd_ptr_q + 2'(rob_count)));
      for (int k = 0; k < RobSlots; k++) begin
        if (k < 32'(in_rob)) begin
          assert (rob_word[k] == expected_rob(slot[k]));
        end
      end

      // entries in flight, by channel
      assert (32'(held) <= Depth + 1 + RobSlots);
      assert (32'(in_rob) <= 32'(held));
      for (int k = 0; k < MaxHeld; k++) begin
        if (k < 32'(held)) begin
          assert (32'(chan_q[slot[k]]) < Channels);
          assert (kind_q[slot[k]] != 2'd3);
          if (kind_q[slot[k]] != EntryMarker) begin
            assert (tag_q[slot[k]] == chan_count[k][lane(chan_q[slot[k]])]);
          end
          if (kind_q[slot[k]] == EntryDump) begin
            assert (dump_held_q[lane(chan_q[slot[k]])]);
            assert (dump_seq_q[lane(chan_q[slot[k]])] == slot[k]);
          end
        end
      end
      for (int c = 0; c < Channels; c++) begin
        assert (chan_in_q[c] == chan_count[MaxHeld][c]);
        assert (chan_out_q[c] == chan_count[in_rob][c]);
        if (dump_held_q[c]) begin
          assert (SeqW'(dump_seq_q[c] - done_seq_q) < held);
          assert ((kind_q[dump_seq_q[c]] == EntryDump) && (32'(chan_q[dump_seq_q[c]]) == c));
        end
      end

`ifdef COMPLETE
      // dumps in the reorder buffer and the completion stage
      assert (dumps_before[RobSlots] == dump_in_q);
      for (int k = 0; k < RobSlots; k++) begin
        if ((k < 32'(in_rob)) && (kind_q[slot[k]] == EntryDump) && !stale_q[slot[k]]) begin
          assert (dump_chan_q[dumps_before[k]] == chan_q[slot[k]]);
          assert (dump_tag_q[dumps_before[k]] == tag_q[slot[k]]);
        end
      end
      assert (DumpW'(issued_q - retired_q) <= DumpW'(tracked_q - retired_q));
      assert (DumpW'(tracked_q - retired_q) <= DumpW'(dump_in_q - retired_q));
      assert (issue_wait <= DumpW'(2));
      assert (32'(retire_count) == 32'(issue_wait));
      assert (u_done.u_retire_fifo.wr_ptr_q == (retire_rd ^ retire_count[0]));
      for (int k = 0; k < 2; k++) begin
        if (k < 32'(retire_count)) begin
          assert (u_done.u_retire_fifo.mem_q[retire_rd^1'(k)][AccelLsb+:AccelW] == result_id(
              dump_chan_q[retired_q+DumpW'(k)], dump_tag_q[retired_q+DumpW'(k)]
          ));
          assert (u_done.u_retire_fifo.mem_q[retire_rd^1'(k)][OpsLsb+:2] == need(
              retired_q + DumpW'(k)
          ));
        end
      end
      assert (u_done.ops_out_q == 2'(ops_taken_q - ops_done_q));
      assert (OpsW'(ops_taken_q - ops_done_q) <= OpsW'(OpCredits));
      assert (32'(u_done.ops_done_q) == 32'(OpsW'(ops_done_q - ops_owed_q)));
      assert (OpsW'(ops_taken_q - ops_owed_q) == owed_now);
      assert (issue_state != 2'd3);
      assert ((issue_state == 2'd0)
              || (result_valid && !hold_q[issued_q] && (issue_wait < DumpW'(2))));
      assert ((issue_state != IssuePartner) || (!l2_q[issued_q] && aided_q[issued_q]));
`endif
    end
  end

endmodule
