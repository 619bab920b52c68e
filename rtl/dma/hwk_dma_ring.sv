`include "hwk_assert.svh"

module hwk_dma_ring
  import hwk_pkg::*;
  import hwk_dma_pkg::*;
#(
    parameter  int unsigned FifoDepth  = 64,
    localparam int unsigned FifoPtrW   = $clog2(FifoDepth),
    localparam int unsigned FifoCountW = $clog2(FifoDepth + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        rec_valid_i,
    input  record_t                     rec_i,
    input  logic                        reg_valid_i,
    input  logic                        reg_write_i,
    input  logic      [RingOffsetW-1:0] reg_offset_i,
    input  logic      [           31:0] reg_wdata_i,
    output logic                        rsp_valid_o,
    output logic                        rsp_error_o,
    output logic      [           31:0] rsp_rdata_o,
    output logic                        can_pop_o,
    input  logic                        pop_i,
    output record_t                     pop_data_o,
    output axi_addr_t                   pop_addr_o,
    input  logic                        b_valid_i,
    input  logic                        b_error_i,
    input  logic                        b_unknown_i,
    output logic                        irq_drop_o,
    output logic                        irq_err_o
);

  function automatic ring_index_t next_index(ring_index_t index, ring_index_t size);
    return (index + 1'b1 == size) ? '0 : index + 1'b1;
  endfunction

  // registers
  axi_addr_t                    base_q;
  ring_index_t                  size_q;
  ring_index_t                  wr_q;
  ring_index_t                  rd_q;
  logic        [    DropsW-1:0] drops_q;
  logic                         enable_q;
  logic                         stopped_q;
  logic                         unknown_id_q;

  // a full ring is judged on slots already handed out, so alloc_next_q runs
  // ahead of the write index by the records in the fifo and in flight
  ring_index_t                  alloc_next_q;
  ring_index_t                  issue_q;
  logic        [ InflightW-1:0] inflight_q;
  logic        [ InflightW-1:0] stale_q;

  // record fifo
  logic        [  FifoPtrW-1:0] fifo_wr_q;
  logic        [  FifoPtrW-1:0] fifo_rd_q;
  logic        [FifoCountW-1:0] fifo_count_q;

  logic                         running;
  logic                         ring_full;
  logic                         fifo_full;
  logic                         accept;
  logic                         in_drop;
  logic                         flush;
  logic                         b_stale;
  logic                         b_fail;
  logic                         b_okay;
  logic        [ InflightW-1:0] inflight_next;

  assign running = enable_q && !stopped_q;
  assign ring_full = (alloc_next_q == rd_q);
  assign fifo_full = (32'(fifo_count_q) == FifoDepth);
  assign accept = rec_valid_i && running && !fifo_full && !ring_full;
  assign in_drop = rec_valid_i && !accept;
  assign flush = !running && (fifo_count_q != '0);

  assign can_pop_o = running && (fifo_count_q != '0) && (32'(inflight_q) < MaxInflight) && !accept;

  assign b_stale = b_valid_i && (stale_q != '0);
  assign b_fail = b_valid_i && (stale_q == '0) && b_error_i;
  assign b_okay = b_valid_i && (stale_q == '0) && !b_error_i;
  assign inflight_next = inflight_q + InflightW'(pop_i) - InflightW'(b_valid_i);

  // register access
  logic        reg_write_ok;
  logic        reg_error;
  logic [31:0] reg_rdata;
  logic        enable_rise;
  logic        resume;
  logic        drops_clear;

  always_comb begin
    reg_error = 1'b0;
    reg_rdata = '0;
    case (reg_offset_i)
      BaseLoOffset: begin
        reg_rdata = base_q[31:0];
        reg_error = reg_write_i && (enable_q || (reg_wdata_i[RecordBytesLog2-1:0] != '0));
      end
      BaseHiOffset: begin
        reg_rdata = 32'(base_q[AxiAddrW-1:32]);
        reg_error = reg_write_i && (enable_q || (reg_wdata_i[31:AxiAddrW-32] != '0));
      end
      SizeOffset: begin
        reg_rdata = 32'(size_q);
        reg_error = reg_write_i && (enable_q || (reg_wdata_i < RingSizeMin)
                                 || (reg_wdata_i[31:RingIndexW] != '0));
      end
      WrOffset: begin
        reg_rdata = 32'(wr_q);
        reg_error = reg_write_i;
      end
      RdOffset: begin
        reg_rdata = 32'(rd_q);
        reg_error = reg_write_i && (reg_wdata_i >= 32'(size_q));
      end
      DropsOffset: begin
        reg_rdata = drops_q;
        reg_error = reg_write_i;
      end
      CtrlOffset: begin
        reg_rdata = {30'b0, stopped_q, enable_q};
        reg_error = reg_write_i && reg_wdata_i[0] && !enable_q
                 && ((32'(size_q) < RingSizeMin) || (rd_q >= size_q) || unknown_id_q);
        reg_error = reg_error || (reg_write_i && reg_wdata_i[1] && unknown_id_q);
      end
      default: reg_error = 1'b1;
    endcase
  end

  assign reg_write_ok = reg_valid_i && reg_write_i && !reg_error;
  assign enable_rise = reg_write_ok && (reg_offset_i == CtrlOffset) && reg_wdata_i[0] && !enable_q;
  assign resume = reg_write_ok && (reg_offset_i == CtrlOffset) && reg_wdata_i[1] && stopped_q;
  assign drops_clear = reg_write_ok && (reg_offset_i == CtrlOffset) && reg_wdata_i[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_error_o <= 1'b0;
      rsp_rdata_o <= '0;
    end else begin
      rsp_valid_o <= reg_valid_i;
      rsp_error_o <= reg_valid_i && reg_error;
      rsp_rdata_o <= (reg_valid_i && !reg_write_i) ? reg_rdata : '0;
    end
  end

  // drop count, saturating
  logic [FifoCountW+1:0] drop_inc;
  logic [      DropsW:0] drops_sum;

  assign drop_inc = (FifoCountW + 2)'(in_drop) + (FifoCountW + 2)'(b_stale || b_fail)
                  + (flush ? (FifoCountW + 2)'(fifo_count_q) : '0);
  assign drops_sum = {1'b0, drops_clear ? '0 : drops_q} + (DropsW + 1)'(drop_inc);

  // ring state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      size_q <= '0;
      wr_q <= '0;
      rd_q <= '0;
      drops_q <= '0;
      enable_q <= 1'b0;
      stopped_q <= 1'b0;
      unknown_id_q <= 1'b0;
      alloc_next_q <= '0;
      issue_q <= '0;
      inflight_q <= '0;
      stale_q <= '0;
      irq_drop_o <= 1'b0;
      irq_err_o <= 1'b0;
    end else begin
      inflight_q <= inflight_next;
      irq_drop_o <= (drop_inc != '0);
      irq_err_o <= b_fail || b_unknown_i;
      drops_q <= drops_sum[DropsW] ? '1 : drops_sum[DropsW-1:0];

      if (reg_write_ok) begin
        case (reg_offset_i)
          BaseLoOffset: base_q[31:0] <= reg_wdata_i;
          BaseHiOffset: base_q[AxiAddrW-1:32] <= reg_wdata_i[AxiAddrW-33:0];
          SizeOffset: size_q <= ring_index_t'(reg_wdata_i);
          RdOffset: rd_q <= ring_index_t'(reg_wdata_i);
          CtrlOffset: enable_q <= reg_wdata_i[0];
          default: ;
        endcase
      end

      // slots
      if (enable_rise) begin
        wr_q <= rd_q;
        alloc_next_q <= next_index(rd_q, size_q);
        issue_q <= rd_q;
      end else begin
        if (b_okay) begin
          wr_q <= next_index(wr_q, size_q);
        end
        if (resume) begin
          alloc_next_q <= next_index(wr_q, size_q);
          issue_q <= wr_q;
        end else begin
          if (accept) begin
            alloc_next_q <= next_index(alloc_next_q, size_q);
          end
          if (pop_i) begin
            issue_q <= next_index(issue_q, size_q);
          end
        end
      end

      // stop on the first error, and let every burst still in flight drain
      // without moving the write index
      // A response with an unknown id answers one burst of either ring, which can never be known,
      // so both rings stay stopped until reset to keep their in-flight counts from going wrong.
      if (b_unknown_i) begin
        unknown_id_q <= 1'b1;
      end
      if (b_fail || b_unknown_i) begin
        stopped_q <= 1'b1;
        stale_q   <= inflight_next;
      end else if (enable_rise) begin
        stale_q <= inflight_next;
      end else if (b_stale) begin
        stale_q <= stale_q - 1'b1;
      end
      if (resume) begin
        stopped_q <= 1'b0;
      end
    end
  end

  // fifo pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q <= '0;
      fifo_rd_q <= '0;
      fifo_count_q <= '0;
    end else begin
      if (accept) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (flush) begin
        fifo_rd_q <= fifo_wr_q;
        fifo_count_q <= '0;
      end else begin
        if (pop_i) begin
          fifo_rd_q <= fifo_rd_q + 1'b1;
        end
        fifo_count_q <= fifo_count_q + FifoCountW'(accept) - FifoCountW'(pop_i);
      end
    end
  end

  // record storage
  hwk_ram_sp #(
      .Depth(FifoDepth),
      .Width(RecordW)
  ) u_fifo_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (accept || pop_i),
      .we_i   (accept),
      .addr_i (accept ? fifo_wr_q : fifo_rd_q),
      .wdata_i(rec_i),
      .rdata_o(pop_data_o)
  );

  // burst address over two cycles, with the carry of the slot add registered
  localparam int unsigned AddrLoW = RingIndexW + RecordBytesLog2;

  logic [        RingIndexW:0] addr_mid_q;
  logic [AxiAddrW-AddrLoW-1:0] addr_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_mid_q <= '0;
      addr_hi_q  <= '0;
    end else if (pop_i) begin
      addr_mid_q <= {1'b0, base_q[AddrLoW-1:RecordBytesLog2]} + {1'b0, issue_q};
      addr_hi_q  <= base_q[AxiAddrW-1:AddrLoW];
    end
  end

  assign pop_addr_o = {
    addr_hi_q + (AxiAddrW - AddrLoW)'(addr_mid_q[RingIndexW]),
    addr_mid_q[RingIndexW-1:0],
    RecordBytesLog2'(0)
  };

  `HWK_ASSERT(pop_allowed_a, pop_i |-> can_pop_o, clk_i, rst_ni)
  `HWK_ASSERT(inflight_bound_a, 32'(inflight_q) <= MaxInflight, clk_i, rst_ni)
  `HWK_ASSERT(no_response_unasked_a, b_valid_i |-> (inflight_q != '0), clk_i, rst_ni)
  `HWK_ASSERT(stale_bound_a, stale_q <= inflight_q, clk_i, rst_ni)
  `HWK_ASSERT(fifo_bound_a, 32'(fifo_count_q) <= FifoDepth, clk_i, rst_ni)
  `HWK_ASSERT(fifo_pointers_a, fifo_wr_q == fifo_rd_q + FifoPtrW'(fifo_count_q), clk_i, rst_ni)
  `HWK_ASSERT(indices_in_ring_a,
              enable_q |-> (wr_q < size_q) && (issue_q < size_q) && (alloc_next_q < size_q), clk_i,
              rst_ni)
  `HWK_ASSERT(no_pop_while_stopped_a, stopped_q |-> !pop_i, clk_i, rst_ni)
  `HWK_ASSERT(stopped_drains_a, stopped_q |-> !b_okay, clk_i, rst_ni)
  `HWK_ASSERT(unknown_id_stays_stopped_a, unknown_id_q |-> stopped_q, clk_i, rst_ni)
  `HWK_ASSERT(one_response_source_a, !(b_valid_i && b_unknown_i), clk_i, rst_ni)

  // record order and slots
  logic        [FifoPtrW+1:0] accept_count_q;
  logic        [FifoPtrW+1:0] pop_count_q;
  logic        [FifoPtrW+1:0] entry_count_q  [FifoDepth];
  logic                       popped_q;
  ring_index_t                slot_q;
  ring_index_t                pop_slot_q;
  axi_addr_t                  pop_base_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      entry_count_q[fifo_wr_q] <= accept_count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_count_q <= '0;
      pop_count_q <= '0;
      popped_q <= 1'b0;
      slot_q <= '0;
      pop_slot_q <= '0;
      pop_base_q <= '0;
    end else begin
      popped_q <= pop_i;
      accept_count_q <= accept_count_q + (FifoPtrW + 2)'(accept);
      if (flush) begin
        pop_count_q <= accept_count_q;
      end else if (pop_i) begin
        pop_count_q <= pop_count_q + 1'b1;
        pop_slot_q  <= slot_q;
        pop_base_q  <= base_q;
      end
      if (enable_rise) begin
        slot_q <= rd_q;
      end else if (resume) begin
        slot_q <= wr_q;
      end else if (pop_i) begin
        slot_q <= next_index(slot_q, size_q);
      end
    end
  end

  `HWK_ASSERT(fifo_holds_accepted_a,
              32'(FifoCountW'(accept_count_q - pop_count_q)) == 32'(fifo_count_q), clk_i, rst_ni)
  `HWK_ASSERT(pop_in_order_a, pop_i |-> entry_count_q[fifo_rd_q] == pop_count_q, clk_i, rst_ni)
  `HWK_ASSERT(base_aligned_a, base_q[RecordBytesLog2-1:0] == '0, clk_i, rst_ni)
  `HWK_ASSERT(next_slot_a, issue_q == slot_q, clk_i, rst_ni)
  `HWK_ASSERT(
      pop_slot_address_a,
      popped_q |-> pop_addr_o == pop_base_q + axi_addr_t'({pop_slot_q, RecordBytesLog2'(0)}),
      clk_i, rst_ni)
  `HWK_ASSERT(read_index_in_ring_a, enable_q |-> rd_q < size_q, clk_i, rst_ni)

endmodule
