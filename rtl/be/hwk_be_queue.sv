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
  localparam int unsigned RamDepth = Depth - 1;
  localparam int unsigned RamAddrW = (RamDepth > 1) ? $clog2(RamDepth) : 1;
  localparam int unsigned RamCountW = $clog2(RamDepth + 1);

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

  // ready follows next cycle's count, low in reset
  logic room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= 32'(queue_count) + 32'(push) - 32'(dispatch_o) < Depth;
    end
  end

  assign be_ready_o = room_q;

  // queue ram behind the head
  // The head is the RAM's read register, read in the cycle that frees the head. An entry that
  // arrives while the RAM holds none skips it through the bypass register, because a read of
  // the word being written returns the old word.
  logic head_valid_q;
  logic head_bypass_q;
  queue_word_t bypass_q;
  queue_word_t ram_head;
  logic [RamCountW-1:0] stored_q;
  logic [RamAddrW-1:0] write_addr_q;
  logic [RamAddrW-1:0] read_addr_q;
  logic head_free;
  logic ram_read;
  logic ram_write;
  logic bypass_load;

  assign head_free = !head_valid_q || dispatch_o;
  assign ram_read = head_free && (stored_q != '0);
  assign bypass_load = head_free && (stored_q == '0) && push;
  assign ram_write = push && !bypass_load;

  hwk_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(queue_word_t))
  ) u_queue_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_read),
      .raddr_i(read_addr_q),
      .rdata_o(ram_head),
      .we_i   (ram_write),
      .waddr_i(write_addr_q),
      .wdata_i(queue_in)
  );

  function automatic logic [RamAddrW-1:0] next_addr(logic [RamAddrW-1:0] addr);
    return (32'(addr) == RamDepth - 1) ? '0 : addr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_bypass_q <= 1'b0;
      stored_q <= '0;
      write_addr_q <= '0;
      read_addr_q <= '0;
    end else begin
      if (head_free) begin
        head_valid_q  <= ram_read || push;
        head_bypass_q <= bypass_load;
      end
      stored_q <= stored_q + RamCountW'(ram_write) - RamCountW'(ram_read);
      if (ram_write) begin
        write_addr_q <= next_addr(write_addr_q);
      end
      if (ram_read) begin
        read_addr_q <= next_addr(read_addr_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass_load) begin
      bypass_q <= queue_in;
    end
  end

  assign queue_head = head_bypass_q ? bypass_q : ram_head;
  assign queue_valid = head_valid_q;
  assign queue_count = QueueCountW'(stored_q) + QueueCountW'(head_valid_q);
  assign queue_in_ready = 32'(queue_count) < Depth;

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
  `HWK_ASSERT(room_mirror_a, be_ready_o |-> queue_in_ready, clk_i, rst_ni)
  `HWK_ASSERT(queue_margin_a, 32'(queue_count) < Depth, clk_i, rst_ni)
  `HWK_ASSERT(marker_never_full_a, push_marker |-> marker_in_ready, clk_i, rst_ni)
  `HWK_ASSERT(marker_margin_a, 32'(marker_count) < Markers, clk_i, rst_ni)
  `HWK_ASSERT(marker_block_ready_a, marker_pop_i |-> marker_fifo_valid, clk_i, rst_ni)
  `HWK_ASSERT(dump_chan_range_a, push_dump |-> (32'(be_entry_i.chan) < Channels), clk_i, rst_ni)
  `HWK_ASSERT(ram_bound_a, 32'(stored_q) <= RamDepth, clk_i, rst_ni)
  `HWK_ASSERT(ram_behind_head_a, (stored_q != '0) |-> head_valid_q, clk_i, rst_ni)
  `HWK_ASSERT(ram_no_overwrite_a, ram_write |-> (32'(stored_q) < RamDepth) || ram_read, clk_i,
              rst_ni)
  `HWK_ASSERT(head_hold_a, queue_valid && !dispatch_o |=> queue_valid && $stable(queue_head),
              clk_i, rst_ni)
  `HWK_ASSERT(dispatch_spacing_a, dispatch_o |=> !dispatch_o [* (Spacing - 1)], clk_i, rst_ni)

endmodule
