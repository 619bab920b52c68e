module formal_dma_ring
  import hwk_pkg::*;
  import hwk_dma_pkg::*;
#(
    parameter int unsigned FifoDepth = 4
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   rec_valid_i,
    input logic                   reg_valid_i,
    input logic                   reg_write_i,
    input logic [RingOffsetW-1:0] reg_offset_i,
    input logic [           31:0] reg_wdata_i,
    input logic                   pop_i,
    input logic                   b_valid_i,
    input logic                   b_error_i,
    input logic                   b_unknown_i
);

  localparam int unsigned SeqW = 8;

  logic      [SeqW-1:0] acc_seq_q;
  logic                 rsp_valid;
  logic                 rsp_error;
  logic      [    31:0] rsp_rdata;
  logic                 can_pop;
  record_t              pop_data;
  axi_addr_t            pop_addr;
  logic                 irq_drop;
  logic                 irq_err;

  // records carry their sequence number in the low bits
  hwk_dma_ring #(
      .FifoDepth(FifoDepth)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rec_valid_i (rec_valid_i),
      .rec_i       (RecordW'(acc_seq_q)),
      .reg_valid_i (reg_valid_i),
      .reg_write_i (reg_write_i),
      .reg_offset_i(reg_offset_i),
      .reg_wdata_i (reg_wdata_i),
      .rsp_valid_o (rsp_valid),
      .rsp_error_o (rsp_error),
      .rsp_rdata_o (rsp_rdata),
      .can_pop_o   (can_pop),
      .pop_i       (pop_i),
      .pop_data_o  (pop_data),
      .pop_addr_o  (pop_addr),
      .b_valid_i   (b_valid_i),
      .b_error_i   (b_error_i),
      .b_unknown_i (b_unknown_i),
      .irq_drop_o  (irq_drop),
      .irq_err_o   (irq_err)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  function automatic ring_index_t step(ring_index_t index, ring_index_t size);
    return (index + 1'b1 == size) ? '0 : index + 1'b1;
  endfunction

  // environment: the writer pops only when offered, and each burst is answered once
  logic [InflightW-1:0] bursts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + InflightW'(pop_i) - InflightW'(b_valid_i);
    end
  end

  always_comb begin
    assume (started_q || !rst_ni);
    assume (!pop_i || can_pop);
    assume (!b_valid_i || (bursts_q != '0));
    assume (!(b_valid_i && b_unknown_i));
  end

  // scoreboard
  logic [SeqW-1:0] pop_seq_q;
  logic [SeqW-1:0] expect_q;
  logic            popped_q;
  ring_index_t     slot_q;
  ring_index_t     expect_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_seq_q <= '0;
      pop_seq_q <= '0;
      expect_q <= '0;
      popped_q <= 1'b0;
      slot_q <= '0;
      expect_slot_q <= '0;
    end else begin
      popped_q <= pop_i;
      if (dut.accept) begin
        acc_seq_q <= acc_seq_q + 1'b1;
      end
      if (dut.flush) begin
        pop_seq_q <= acc_seq_q;
      end else if (pop_i) begin
        pop_seq_q <= pop_seq_q + 1'b1;
        expect_q <= pop_seq_q;
        expect_slot_q <= slot_q;
      end
      if (dut.enable_rise) begin
        slot_q <= dut.rd_q;
      end else if (dut.resume) begin
        slot_q <= dut.wr_q;
      end else if (pop_i) begin
        slot_q <= step(slot_q, dut.size_q);
      end
    end
  end

  logic [SeqW-1:0] held;

  assign held = acc_seq_q - pop_seq_q;

  always_comb begin
    if (rst_ni) begin
`ifdef ORDER
      // records leave in order, none lost or repeated
      assert (32'(held) == 32'(dut.fifo_count_q));
      assert (!popped_q || (pop_data[SeqW-1:0] == expect_q));
`endif
`ifdef SLOTS
      // each record takes the next slot, written at its own address
      assert (dut.base_q[RecordBytesLog2-1:0] == '0);
      assert (dut.issue_q == slot_q);
      assert (!popped_q || (pop_addr == dut.base_q + {expect_slot_q, 6'b0}));
`endif
`ifdef BOUNDS
      // indices stay inside the ring
      if (dut.enable_q) begin
        assert ((dut.wr_q < dut.size_q) && (dut.issue_q < dut.size_q)
                && (dut.alloc_next_q < dut.size_q) && (dut.rd_q < dut.size_q));
      end
`endif
    end
  end

endmodule
