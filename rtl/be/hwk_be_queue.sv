`include "hwk_assert.svh"

module hwk_be_queue
  import hwk_pkg::*;
  import hwk_be_pkg::*;
#(
    parameter int unsigned Depth    = QueueDepth,
    parameter int unsigned Markers  = MarkerDepth,
    parameter int unsigned Channels = NumChannels,
    parameter int unsigned Spacing  = EntrySpacing
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        be_valid_i,
    output logic        be_ready_o,
    input  be_entry_t   be_entry_i,
    input  acc_t        be_acc_i,
    input  logic        dispatch_allow_i,
    output logic        dispatch_o,
    output logic        dispatch_dump_o,
    output channel_t    dispatch_chan_o,
    output logic        entry_valid_o,
    output queue_word_t entry_o,
    output dump_tag_t   entry_tag_o,
    output acc_t        entry_acc_o,
    input  logic        marker_pop_i,
    output block_t      marker_block_o,
    output logic        busy_o
);

  localparam int unsigned QueueCountW = $clog2(Depth + 1);
  localparam int unsigned MarkerCountW = $clog2(Markers + 1);
  localparam int unsigned BufferAddrW = $clog2(Channels);
  localparam int unsigned SpacingCountW = $clog2(Spacing);

  // entries in arrival order
  queue_word_t queue_in;
  queue_word_t queue_head;
  logic queue_in_ready;
  logic queue_valid;
  logic [QueueCountW-1:0] queue_count;
  logic push;
  logic push_dump;
  logic push_marker;

  assign push = be_valid_i && be_ready_o;
  assign push_dump = push && (be_entry_i.kind == EntryDump);
  assign push_marker = push && (be_entry_i.kind == EntryMarker);
  assign queue_in = '{kind: be_entry_i.kind, chan: be_entry_i.chan, gen: be_entry_i.gen};
  assign be_ready_o = queue_in_ready;

  hwk_fifo_sync #(
      .Width($bits(queue_word_t)),
      .Depth(Depth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (be_valid_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(dispatch_o),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // marker blocks
  logic marker_in_ready;
  logic marker_fifo_valid;
  logic [MarkerCountW-1:0] marker_count;

  hwk_fifo_sync #(
      .Width($bits(block_t)),
      .Depth(Markers)
  ) u_marker_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_marker),
      .in_ready_o (marker_in_ready),
      .in_data_i  (be_entry_i.block),
      .out_valid_o(marker_fifo_valid),
      .out_ready_i(marker_pop_i),
      .out_data_o (marker_block_o),
      .count_o    (marker_count)
  );

  // dump buffer, one word of sums and tag per channel
  logic dump_ram_en;
  dump_word_t dump_ram_in;
  dump_word_t dump_ram_word;

  assign dump_ram_in = '{
          tag: '{block: be_entry_i.block, offset: be_entry_i.offset, period: be_entry_i.period},
          acc: be_acc_i
      };

  hwk_ram_sp #(
      .Depth(Channels),
      .Width(DumpWordW)
  ) u_dump_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (dump_ram_en),
      .we_i   (push_dump),
      .addr_i (BufferAddrW'(push_dump ? be_entry_i.chan : queue_head.chan)),
      .wdata_i(dump_ram_in),
      .rdata_o(dump_ram_word)
  );

  // dispatch, one entry per slot
  // a dump arriving owns the buffer port for its cycle, so dispatch waits
  logic [SpacingCountW-1:0] spacing_q;
  logic entry_valid_q;
  queue_word_t entry_q;

  assign dispatch_o = queue_valid && (spacing_q == '0) && !push_dump && dispatch_allow_i;
  assign dispatch_dump_o = (queue_head.kind == EntryDump);
  assign dispatch_chan_o = queue_head.chan;
  assign dump_ram_en = push_dump || (dispatch_o && dispatch_dump_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
      entry_valid_q <= 1'b0;
      entry_q <= '0;
    end else begin
      if (dispatch_o) begin
        spacing_q <= SpacingCountW'(Spacing - 1);
      end else if (spacing_q != '0) begin
        spacing_q <= spacing_q - 1'b1;
      end
      entry_valid_q <= dispatch_o;
      if (dispatch_o) begin
        entry_q <= queue_head;
      end
    end
  end

  assign entry_valid_o = entry_valid_q;
  assign entry_o = entry_q;
  assign entry_tag_o = dump_ram_word.tag;
  assign entry_acc_o = dump_ram_word.acc;
  assign busy_o = be_valid_i || queue_valid || entry_valid_q;

  `HWK_ASSERT(queue_never_full_a, be_valid_i |-> be_ready_o, clk_i, rst_ni)
  `HWK_ASSERT(queue_margin_a, 32'(queue_count) < Depth, clk_i, rst_ni)
  `HWK_ASSERT(marker_never_full_a, push_marker |-> marker_in_ready, clk_i, rst_ni)
  `HWK_ASSERT(marker_margin_a, 32'(marker_count) < Markers, clk_i, rst_ni)
  `HWK_ASSERT(marker_block_ready_a, marker_pop_i |-> marker_fifo_valid, clk_i, rst_ni)
  `HWK_ASSERT(dump_chan_range_a, push_dump |-> (32'(be_entry_i.chan) < Channels), clk_i, rst_ni)
  `HWK_ASSERT(dispatch_spacing_a, dispatch_o |=> !dispatch_o [* (Spacing - 1)], clk_i, rst_ni)

endmodule
