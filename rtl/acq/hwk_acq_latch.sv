`include "hwk_assert.svh"

module hwk_acq_latch
  import hwk_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              latch_valid_i,
    input  latch_t                            latch_i,
    input  logic                              release_i,
    input  logic                              capturing_i,
    input  sample_index_t                     start_i,
    input  logic                              rd_valid_i,
    input  channel_t                          rd_chan_i,
    output logic                              rd_done_o,
    output latch_t                            rd_data_o,
    input  logic                              cm_rd_valid_i,
    input  channel_t                          cm_rd_chan_i,
    output logic                              cm_rd_done_o,
    output logic          [NumL1Channels-1:0] held_o
);

  localparam int unsigned EntryW = $bits(latch_t);
  localparam int unsigned AddrW = $clog2(NumL1Channels);

  logic [NumL1Channels-1:0] held_q;
  logic write;
  logic read;
  logic read_pending_q;
  logic [AddrW-1:0] read_chan_q;
  logic read_issued_q;
  logic [AddrW-1:0] issued_chan_q;
  logic cm_read;
  logic cm_pending_q;
  logic [AddrW-1:0] cm_chan_q;
  logic cm_issued_q;
  latch_t ram_rdata;

  // Only latches of the capture in progress are taken, because a latch of a
  // start the scheduler took just before a release can arrive after it.
  logic accept_q;
  latch_t latch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= latch_valid_i && (latch_i.kind == LatchSnapshot)
               && (32'(latch_i.chan) < NumL1Channels) && capturing_i
               && (latch_i.sample == start_i) && !release_i;
    end
  end

  always_ff @(posedge clk_i) begin
    latch_q <= latch_i;
  end

  assign write = accept_q;

  // a latch write wins the port, and a read waits for the next free cycle
  assign read = (rd_valid_i || read_pending_q) && !write;

  // the cm search reads behind the register port
  assign cm_read = (cm_rd_valid_i || cm_pending_q) && !write && !(rd_valid_i || read_pending_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cm_pending_q <= 1'b0;
      cm_chan_q <= '0;
      cm_issued_q <= 1'b0;
    end else begin
      if (cm_rd_valid_i) begin
        cm_chan_q <= cm_rd_chan_i[AddrW-1:0];
      end
      cm_pending_q <= (cm_rd_valid_i || cm_pending_q) && !cm_read;
      cm_issued_q  <= cm_read;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      read_pending_q <= 1'b0;
      read_chan_q <= '0;
      read_issued_q <= 1'b0;
      issued_chan_q <= '0;
    end else begin
      if (release_i) begin
        held_q <= '0;
      end else if (write) begin
        held_q[latch_q.chan[AddrW-1:0]] <= 1'b1;
      end
      if (rd_valid_i) begin
        read_chan_q <= rd_chan_i[AddrW-1:0];
      end
      read_pending_q <= (rd_valid_i || read_pending_q) && write;
      read_issued_q  <= read;
      if (read) begin
        issued_chan_q <= rd_valid_i ? rd_chan_i[AddrW-1:0] : read_chan_q;
      end else if (cm_read) begin
        issued_chan_q <= cm_rd_valid_i ? cm_rd_chan_i[AddrW-1:0] : cm_chan_q;
      end
    end
  end

  // a latch write, then a register read, then a cm read
  logic [AddrW-1:0] ram_addr;

  always_comb begin
    if (write) begin
      ram_addr = latch_q.chan[AddrW-1:0];
    end else if (read) begin
      ram_addr = rd_valid_i ? rd_chan_i[AddrW-1:0] : read_chan_q;
    end else begin
      ram_addr = cm_rd_valid_i ? cm_rd_chan_i[AddrW-1:0] : cm_chan_q;
    end
  end

  hwk_ram_sp #(
      .Depth(NumL1Channels),
      .Width(EntryW)
  ) u_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (write || read || cm_read),
      .we_i   (write),
      .addr_i (ram_addr),
      .wdata_i(latch_q),
      .rdata_o(ram_rdata)
  );

  // an entry that is not held reads as zero
  assign rd_done_o = read_issued_q;
  assign cm_rd_done_o = cm_issued_q;
  assign rd_data_o = held_q[issued_chan_q] ? ram_rdata : '0;
  assign held_o = held_q;

  `HWK_ASSERT(read_chan_in_range_a, rd_valid_i |-> 32'(rd_chan_i) < NumL1Channels, clk_i, rst_ni)
  `HWK_ASSERT(no_read_while_pending_a, read_pending_q |-> !rd_valid_i, clk_i, rst_ni)
  `HWK_ASSERT(cm_chan_in_range_a, cm_rd_valid_i |-> 32'(cm_rd_chan_i) < NumL1Channels, clk_i,
              rst_ni)
  `HWK_ASSERT(no_cm_read_while_pending_a, cm_pending_q |-> !cm_rd_valid_i, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ctrl_known_a, {write, read, release_i}, clk_i, rst_ni)

endmodule
