`include "hwk_assert.svh"

module hwk_be_queue_check
  import hwk_pkg::*;
  import hwk_be_pkg::*;
#(
    parameter int unsigned Depth    = QueueDepth,
    parameter int unsigned Markers  = MarkerDepth,
    parameter int unsigned Channels = NumChannels,
    parameter int unsigned Spacing  = EntrySpacing
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        be_valid_i,
    input logic        be_ready_o,
    input be_entry_t   be_entry_i,
    input acc_t        be_acc_i,
    input logic        dispatch_allow_i,
    input logic        dispatch_o,
    input logic        dispatch_dump_o,
    input channel_t    dispatch_chan_o,
    input logic        entry_valid_o,
    input queue_word_t entry_o,
    input dump_tag_t   entry_tag_o,
    input acc_t        entry_acc_o,
    input logic        marker_pop_i,
    input block_t      marker_block_o,
    input logic        busy_o
);

  localparam int unsigned SeqW = $clog2(Depth + 2);
  localparam int unsigned Slots = 2 ** SeqW;
  localparam int unsigned MarkerSeqW = $clog2(Markers + 1);
  localparam int unsigned MarkerSlots = 2 ** MarkerSeqW;

  // entries by arrival number, dumps by channel
  logic                         push;
  logic                         leave_dump;
  logic        [      SeqW-1:0] in_seq_q;
  logic        [      SeqW-1:0] out_seq_q;
  logic        [      SeqW-1:0] next_seq;
  logic        [      SeqW-1:0] held;
  queue_word_t                  word_q       [      Slots];
  dump_tag_t                    tag_q        [   Channels];
  acc_t                         acc_q        [   Channels];
  logic        [MarkerSeqW-1:0] marker_in_q;
  logic        [MarkerSeqW-1:0] marker_out_q;
  block_t                       marker_q     [MarkerSlots];

  assign push = be_valid_i && be_ready_o;
  assign leave_dump = entry_valid_o && (entry_o.kind == EntryDump);
  assign held = in_seq_q - out_seq_q;
  assign next_seq = out_seq_q + SeqW'(entry_valid_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q     <= '0;
      out_seq_q    <= '0;
      marker_in_q  <= '0;
      marker_out_q <= '0;
    end else begin
      if (push) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      if (entry_valid_o) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
      if (push && (be_entry_i.kind == EntryMarker)) begin
        marker_in_q <= marker_in_q + 1'b1;
      end
      if (marker_pop_i) begin
        marker_out_q <= marker_out_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      word_q[in_seq_q] <= '{kind: be_entry_i.kind, chan: be_entry_i.chan, gen: be_entry_i.gen};
      if (be_entry_i.kind == EntryDump) begin
        tag_q[be_entry_i.chan] <= '{
            block: be_entry_i.block,
            offset: be_entry_i.offset,
            period: be_entry_i.period
        };
        acc_q[be_entry_i.chan] <= be_acc_i;
      end
      if (be_entry_i.kind == EntryMarker) begin
        marker_q[marker_in_q] <= be_entry_i.block;
      end
    end
  end

  // cycles in which an entry may be dispatched and is not, and the dumps that arrive meanwhile
  localparam int unsigned WaitW = $clog2(Spacing + Channels + 1) + 1;

  logic waiting;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_dumps_q;

  assign waiting = (held != SeqW'(entry_valid_o)) && dispatch_allow_i && !dispatch_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      wait_dumps_q <= '0;
    end else if (waiting) begin
      wait_q       <= wait_q + 1'b1;
      wait_dumps_q <= wait_dumps_q + WaitW'(push && (be_entry_i.kind == EntryDump));
    end else begin
      wait_q       <= '0;
      wait_dumps_q <= '0;
    end
  end

  `HWK_ASSERT(queue_held_a, 32'(held) <= Depth + 1, clk_i, rst_ni)
  `HWK_ASSERT(queue_busy_a, (held != '0) |-> busy_o, clk_i, rst_ni)
  `HWK_ASSERT(queue_order_a, entry_valid_o |-> (held != '0) && (entry_o == word_q[out_seq_q]),
              clk_i, rst_ni)
  `HWK_ASSERT(
      queue_dispatch_a,
      dispatch_o |-> (held != SeqW'(entry_valid_o)) && (dispatch_dump_o == (word_q[next_seq].kind == EntryDump)) && (dispatch_chan_o == word_q[next_seq].chan),
      clk_i, rst_ni)
  `HWK_ASSERT(
      queue_dump_a,
      leave_dump |-> (entry_tag_o == tag_q[entry_o.chan]) && (entry_acc_o == acc_q[entry_o.chan]),
      clk_i, rst_ni)
  `HWK_ASSERT(
      queue_marker_a,
      marker_pop_i |-> (marker_in_q != marker_out_q) && (marker_block_o == marker_q[marker_out_q]),
      clk_i, rst_ni)

endmodule

bind hwk_be_queue hwk_be_queue_check #(
    .Depth   (Depth),
    .Markers (Markers),
    .Channels(Channels),
    .Spacing (Spacing)
) u_check (.*);
