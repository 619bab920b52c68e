module formal_be_queue
  import hwk_pkg::*;
  import hwk_be_pkg::*;
#(
    parameter int unsigned Depth    = 4,
    parameter int unsigned Markers  = 2,
    parameter int unsigned Channels = 2,
    parameter int unsigned Spacing  = 2
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      be_valid_i,
    input be_entry_t be_entry_i,
    input acc_t      be_acc_i,
    input logic      dispatch_allow_i,
    input logic      marker_pop_i
);

  localparam int unsigned SeqW = 3;
  localparam int unsigned Slots = 2 ** SeqW;
  localparam int unsigned KeepW = 8;

  logic                   be_ready;
  logic                   dispatch;
  logic                   dispatch_dump;
  channel_t               dispatch_chan;
  logic                   entry_valid;
  queue_word_t            entry;
  dump_tag_t              entry_tag;
  acc_t                   entry_acc;
  block_t                 marker_block;
  logic                   busy;
  be_entry_t              entry_in;

  // entries carry their arrival number in the generation field
  logic        [SeqW-1:0] in_seq_q;

  always_comb begin
    entry_in     = be_entry_i;
    entry_in.gen = generation_t'(in_seq_q);
  end

  hwk_be_queue #(
      .Depth   (Depth),
      .Markers (Markers),
      .Channels(Channels),
      .Spacing (Spacing)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .be_valid_i      (be_valid_i),
      .be_ready_o      (be_ready),
      .be_entry_i      (entry_in),
      .be_acc_i        (be_acc_i),
      .dispatch_allow_i(dispatch_allow_i),
      .dispatch_o      (dispatch),
      .dispatch_dump_o (dispatch_dump),
      .dispatch_chan_o (dispatch_chan),
      .entry_valid_o   (entry_valid),
      .entry_o         (entry),
      .entry_tag_o     (entry_tag),
      .entry_acc_o     (entry_acc),
      .marker_pop_i    (marker_pop_i),
      .marker_block_o  (marker_block),
      .busy_o          (busy)
  );

  logic unused_tag;

  assign unused_tag = ^entry_tag;

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // scoreboard by arrival number
  logic                                     push;
  logic                                     push_dump;
  logic                                     push_marker;
  logic                                     leave_dump;
  logic           [    SeqW-1:0]            out_seq_q;
  logic           [    SeqW-1:0]            held;
  be_entry_kind_e [   Slots-1:0]            kind_q;
  channel_t       [   Slots-1:0]            chan_q;
  logic           [   Slots-1:0][KeepW-1:0] acc_q;
  logic           [Channels-1:0]            dump_held_q;
  logic           [    SeqW-1:0]            marker_in_q;
  logic           [    SeqW-1:0]            marker_out_q;
  logic           [   Slots-1:0][KeepW-1:0] marker_block_q;

  assign push = be_valid_i && be_ready;
  assign push_dump = push && (be_entry_i.kind == EntryDump);
  assign push_marker = push && (be_entry_i.kind == EntryMarker);
  assign leave_dump = entry_valid && (entry.kind == EntryDump);
  assign held = in_seq_q - out_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q     <= '0;
      out_seq_q    <= '0;
      dump_held_q  <= '0;
      marker_in_q  <= '0;
      marker_out_q <= '0;
    end else begin
      if (push) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      if (entry_valid) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
      if (push_marker) begin
        marker_in_q <= marker_in_q + 1'b1;
      end
      if (marker_pop_i) begin
        marker_out_q <= marker_out_q + 1'b1;
      end
      for (int c = 0; c < Channels; c++) begin
        if (leave_dump && (32'(entry.chan) == c)) begin
          dump_held_q[c] <= 1'b0;
        end
        if (push_dump && (32'(be_entry_i.chan) == c)) begin
          dump_held_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      kind_q[in_seq_q] <= be_entry_i.kind;
      chan_q[in_seq_q] <= be_entry_i.chan;
      acc_q[in_seq_q]  <= be_acc_i[0][0].q[KeepW-1:0];
    end
    if (push_marker) begin
      marker_block_q[marker_in_q] <= be_entry_i.block[KeepW-1:0];
    end
  end

  // environment
  // A channel has one dump in the back end at most. A marker block is popped only after its
  // marker was taken, which is weaker than the back end's own rule.
  always_comb begin
    assume (started_q || !rst_ni);
    assume (!be_valid_i || (32'(be_entry_i.chan) < Channels));
    assume (!be_valid_i || (be_entry_i.kind != 2'd3));
    assume (!(be_valid_i && (be_entry_i.kind == EntryDump)) || !dump_held_q[be_entry_i.chan]);
    assume (!(be_valid_i && (be_entry_i.kind == EntryMarker))
            || (32'(SeqW'(marker_in_q - marker_out_q)) < Markers));
    assume (!marker_pop_i || (marker_in_q != marker_out_q));
  end

  always_comb begin
    if (rst_ni) begin
`ifdef ORDER
      // entries leave once each and in arrival order, and the queue is busy while it holds one
      assert (32'(held) <= Depth + 1);
      assert (!entry_valid || (held != '0));
      assert (!entry_valid || (entry.gen[SeqW-1:0] == out_seq_q));
      assert (!entry_valid || ((entry.kind == kind_q[out_seq_q]) && (entry.chan == chan_q[out_seq_q])));
      assert (!dispatch || ((dispatch_dump == (kind_q[out_seq_q + SeqW'(entry_valid)] == EntryDump))
              && (dispatch_chan == chan_q[out_seq_q + SeqW'(entry_valid)])));
      assert ((held == '0) || busy);
`endif
`ifdef DUMPS
      // a dump leaves with its own sums
      assert (!leave_dump || (entry_acc[0][0].q[KeepW-1:0] == acc_q[out_seq_q]));
`endif
`ifdef MARKERS
      // each marker block is handed out once and in order
      assert (!marker_pop_i || (marker_block[KeepW-1:0] == marker_block_q[marker_out_q]));
`endif
    end
  end

  // induction helpers over the head, the queue RAM, the dump buffer and the marker FIFO
  localparam int unsigned RamDepth = Depth - 1;

  logic [SeqW-1:0] head_seq;
  logic [SeqW-1:0] dump_seq_q[Channels];
  queue_word_t ram_word[RamDepth];
  logic [KeepW-1:0] marker_word[Markers];

  assign head_seq = out_seq_q + SeqW'(entry_valid);

  always_ff @(posedge clk_i) begin
    if (push_dump) begin
      dump_seq_q[be_entry_i.chan] <= in_seq_q;
    end
  end

  function automatic int unsigned wrap(int unsigned addr);
    return (addr >= RamDepth) ? addr - RamDepth : addr;
  endfunction

  function automatic int unsigned marker_wrap(int unsigned addr);
    return (addr >= Markers) ? addr - Markers : addr;
  endfunction

  always_comb begin
    for (int k = 0; k < RamDepth; k++) begin
      ram_word[k] = dut.u_queue_ram.mem_q[wrap(32'(dut.read_addr_q)+k)];
    end
    for (int k = 0; k < Markers; k++) begin
      marker_word[k] =
          dut.u_marker_fifo.mem_q[marker_wrap(32'(dut.u_marker_fifo.rd_ptr_q)+k)][KeepW-1:0];
    end
  end

  function automatic logic same_entry(queue_word_t word, logic [SeqW-1:0] seq);
    return (word.gen[SeqW-1:0] == seq) && (word.kind == kind_q[seq]) && (word.chan == chan_q[seq]);
  endfunction

  always_comb begin
    if (rst_ni) begin
      assert (32'(held) == 32'(entry_valid) + 32'(dut.head_valid_q) + 32'(dut.stored_q));
      assert ((dut.stored_q == '0) || dut.head_valid_q);
      assert (32'(dut.read_addr_q) < RamDepth);
      assert (32'(dut.write_addr_q) == wrap(32'(dut.read_addr_q) + 32'(dut.stored_q)));
      assert (!entry_valid || same_entry(entry, out_seq_q));
      assert (!dut.head_valid_q || same_entry(dut.queue_head, head_seq));
      for (int k = 0; k < RamDepth; k++) begin
        assert ((k >= 32'(dut.stored_q)) || same_entry(ram_word[k], head_seq + 1'b1 + SeqW'(k)));
      end
      for (int k = 0; k < Slots; k++) begin
        if (k < 32'(held)) begin
          assert (32'(chan_q[out_seq_q+SeqW'(k)]) < Channels);
        end
        if ((k < 32'(held)) && (kind_q[out_seq_q+SeqW'(k)] == EntryDump)) begin
          assert (dump_held_q[chan_q[out_seq_q+SeqW'(k)]]);
          assert (dump_seq_q[chan_q[out_seq_q+SeqW'(k)]] == out_seq_q + SeqW'(k));
        end
      end
      for (int c = 0; c < Channels; c++) begin
        if (dump_held_q[c]) begin
          assert (SeqW'(dump_seq_q[c] - out_seq_q) < held);
          assert ((kind_q[dump_seq_q[c]] == EntryDump) && (32'(chan_q[dump_seq_q[c]]) == c));
          assert (dut.u_dump_buffer.mem_q[c] == acc_q[dump_seq_q[c]]);
        end
      end
      assert (32'(dut.marker_count) == 32'(SeqW'(marker_in_q - marker_out_q)));
      assert (32'(dut.marker_count) <= Markers);
      assert (32'(dut.u_marker_fifo.rd_ptr_q) < Markers);
      assert (32'(dut.u_marker_fifo.wr_ptr_q) == marker_wrap(
          32'(dut.u_marker_fifo.rd_ptr_q) + 32'(dut.marker_count)
      ));
      for (int k = 0; k < Markers; k++) begin
        if (k < 32'(dut.marker_count)) begin
          assert (marker_word[k] == marker_block_q[marker_out_q+SeqW'(k)]);
        end
      end
    end
  end

endmodule
