`include "hwk_assert.svh"

module hwk_dma_top
  import hwk_pkg::*;
  import hwk_dma_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            meas_rec_valid_i,
    input  record_t         meas_rec_i,
    input  logic            acq_rec_valid_i,
    input  record_t         acq_rec_i,
    output logic     [ 3:0] m_axi_awid_o,
    output logic     [39:0] m_axi_awaddr_o,
    output logic     [ 7:0] m_axi_awlen_o,
    output logic     [ 2:0] m_axi_awsize_o,
    output logic     [ 1:0] m_axi_awburst_o,
    output logic     [ 3:0] m_axi_awcache_o,
    output logic     [ 2:0] m_axi_awprot_o,
    output logic            m_axi_awvalid_o,
    input  logic            m_axi_awready_i,
    output logic     [63:0] m_axi_wdata_o,
    output logic     [ 7:0] m_axi_wstrb_o,
    output logic            m_axi_wlast_o,
    output logic            m_axi_wvalid_o,
    input  logic            m_axi_wready_i,
    input  logic     [ 3:0] m_axi_bid_i,
    input  logic     [ 1:0] m_axi_bresp_i,
    input  logic            m_axi_bvalid_i,
    output logic            m_axi_bready_o,
    output logic            irq_meas_drop_o,
    output logic            irq_acq_drop_o,
    output logic            irq_meas_err_o,
    output logic            irq_acq_err_o,
    input  reg_req_t        reg_req_i,
    output reg_rsp_t        reg_rsp_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned NumRings = 2;
  localparam int unsigned NumEntries = 2;

  // port registers
  // requests and records wait the same cycle, which keeps their order against each other
  reg_req_t                reg_req_q;
  logic     [NumRings-1:0] rec_valid_q;
  record_t  [NumRings-1:0] rec_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      reg_req_q   <= '0;
      rec_valid_q <= '0;
    end else begin
      reg_req_q   <= reg_req_i;
      rec_valid_q <= {acq_rec_valid_i, meas_rec_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    rec_q <= {acq_rec_i, meas_rec_i};
  end

  // register decode
  logic                                 full_word;
  logic [NumRings-1:0]                  ring_hit;
  logic [NumRings-1:0][RingOffsetW-1:0] ring_offset;
  logic [NumRings-1:0]                  ring_rsp_valid;
  logic [NumRings-1:0]                  ring_rsp_error;
  logic [NumRings-1:0][           31:0] ring_rsp_rdata;
  logic                                 miss_rsp_q;

  assign full_word = (reg_req_q.addr[1:0] == 2'b00)
                  && (!reg_req_q.write || (reg_req_q.wstrb == 4'hF));
  assign ring_offset[RingMeas] = RingOffsetW'(reg_req_q.addr - MeasRingAddr);
  assign ring_offset[RingAcq] = RingOffsetW'(reg_req_q.addr - AcqRingAddr);
  assign ring_hit[RingMeas] = reg_req_q.valid && full_word && (reg_req_q.addr >= MeasRingAddr)
                           && (reg_req_q.addr <= MeasRingAddr + RegAddrW'(CtrlOffset));
  assign ring_hit[RingAcq] = reg_req_q.valid && full_word && (reg_req_q.addr >= AcqRingAddr)
                          && (reg_req_q.addr <= AcqRingAddr + RegAddrW'(CtrlOffset));

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      miss_rsp_q <= 1'b0;
    end else begin
      miss_rsp_q <= reg_req_q.valid && (ring_hit == '0);
    end
  end

  // the merged answer is registered once more, which the bus allows
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;

  always_comb begin
    rsp_d = '0;
    if (miss_rsp_q) begin
      rsp_d = '{ready: 1'b1, error: 1'b1, rdata: '0};
    end
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (ring_rsp_valid[r]) begin
        rsp_d = '{ready: 1'b1, error: ring_rsp_error[r], rdata: ring_rsp_rdata[r]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_o = rsp_q;

  // rings
  logic      [NumRings-1:0] can_pop;
  logic      [NumRings-1:0] pop;
  record_t   [NumRings-1:0] pop_data;
  axi_addr_t [NumRings-1:0] pop_addr;
  logic      [NumRings-1:0] b_valid;
  logic                     b_error;
  logic      [NumRings-1:0] irq_drop;
  logic      [NumRings-1:0] irq_err;

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    hwk_dma_ring #(
        .FifoDepth((r == RingMeas) ? MeasFifoRecords : AcqFifoRecords)
    ) u_ring (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .rec_valid_i (rec_valid_q[r]),
        .rec_i       (rec_q[r]),
        .reg_valid_i (ring_hit[r]),
        .reg_write_i (reg_req_q.write),
        .reg_offset_i(ring_offset[r]),
        .reg_wdata_i (reg_req_q.wdata),
        .rsp_valid_o (ring_rsp_valid[r]),
        .rsp_error_o (ring_rsp_error[r]),
        .rsp_rdata_o (ring_rsp_rdata[r]),
        .can_pop_o   (can_pop[r]),
        .pop_i       (pop[r]),
        .pop_data_o  (pop_data[r]),
        .pop_addr_o  (pop_addr[r]),
        .b_valid_i   (b_valid[r]),
        .b_error_i   (b_error),
        .irq_drop_o  (irq_drop[r]),
        .irq_err_o   (irq_err[r])
    );
  end

  assign irq_meas_drop_o = irq_drop[RingMeas];
  assign irq_acq_drop_o  = irq_drop[RingAcq];
  assign irq_meas_err_o  = irq_err[RingMeas];
  assign irq_acq_err_o   = irq_err[RingAcq];

  // burst buffer
  // Entries fill in order. An entry hands its AW to the AW slice, and sends
  // its W beats only after that AW has left the port.
  logic      [NumEntries-1:0] entry_valid_q;
  logic      [NumEntries-1:0] entry_aw_done_q;
  logic      [NumEntries-1:0] entry_aw_sent_q;
  ring_e     [NumEntries-1:0] entry_ring_q;
  axi_addr_t [NumEntries-1:0] entry_addr_q;
  record_t   [NumEntries-1:0] entry_data_q;
  logic                       alloc_ptr_q;
  logic                       aw_ptr_q;
  logic                       aw_sent_ptr_q;
  logic                       aw_port_fire_q;
  logic                       w_ptr_q;
  logic      [     BeatW-1:0] beat_q;
  logic                       pop_pending_q;
  ring_e                      pop_ring_q;
  ring_e                      last_grant_q;
  logic                       bready_q;

  logic      [NumEntries-1:0] entry_valid_d;
  logic      [NumEntries-1:0] entry_aw_done_d;
  logic      [NumEntries-1:0] entry_aw_sent_d;
  ring_e     [NumEntries-1:0] entry_ring_d;
  axi_addr_t [NumEntries-1:0] entry_addr_d;
  record_t   [NumEntries-1:0] entry_data_d;
  logic                       aw_ptr_d;
  logic                       aw_sent_ptr_d;
  logic                       w_ptr_d;
  logic      [     BeatW-1:0] beat_d;

  logic                       space;
  logic                       awvalid_q;
  logic      [    AxiIdW-1:0] awid_q;
  axi_addr_t                  awaddr_q;
  logic                       wvalid_q;
  logic                       wlast_q;
  logic      [  AxiDataW-1:0] wdata_q;
  logic                       aw_fire;
  logic                       w_fire;
  logic                       w_done;
  ring_e                      grant;
  logic                       grant_valid;

  assign space = (32'(entry_valid_q[0]) + 32'(entry_valid_q[1]) + 32'(pop_pending_q)) < NumEntries;

  // round robin between the rings
  always_comb begin
    grant_valid = space && (can_pop != '0);
    if (can_pop[RingMeas] && can_pop[RingAcq]) begin
      grant = (last_grant_q == RingMeas) ? RingAcq : RingMeas;
    end else begin
      grant = can_pop[RingAcq] ? RingAcq : RingMeas;
    end
  end

  assign pop[RingMeas] = grant_valid && (grant == RingMeas);
  assign pop[RingAcq]  = grant_valid && (grant == RingAcq);

  // handshakes with the output slices
  logic aw_slice_ready;
  logic w_slice_ready;

  assign aw_fire = awvalid_q && aw_slice_ready;
  assign w_fire  = wvalid_q && w_slice_ready;
  assign w_done  = w_fire && wlast_q;

  always_comb begin
    entry_valid_d = entry_valid_q;
    entry_aw_done_d = entry_aw_done_q;
    entry_aw_sent_d = entry_aw_sent_q;
    entry_ring_d = entry_ring_q;
    entry_addr_d = entry_addr_q;
    aw_ptr_d = aw_ptr_q;
    aw_sent_ptr_d = aw_sent_ptr_q;
    w_ptr_d = w_ptr_q;
    beat_d = beat_q;

    if (pop_pending_q) begin
      entry_valid_d[alloc_ptr_q] = 1'b1;
      entry_ring_d[alloc_ptr_q]  = pop_ring_q;
      entry_addr_d[alloc_ptr_q]  = pop_addr[pop_ring_q];
    end

    if (aw_fire) begin
      entry_aw_done_d[aw_ptr_q] = 1'b1;
      aw_ptr_d = !aw_ptr_q;
    end

    if (aw_port_fire_q) begin
      entry_aw_sent_d[aw_sent_ptr_q] = 1'b1;
      aw_sent_ptr_d = !aw_sent_ptr_q;
    end

    if (w_fire) begin
      beat_d = beat_q + 1'b1;
    end
    if (w_done) begin
      entry_valid_d[w_ptr_q] = 1'b0;
      entry_aw_done_d[w_ptr_q] = 1'b0;
      entry_aw_sent_d[w_ptr_q] = 1'b0;
      w_ptr_d = !w_ptr_q;
    end
  end

  // record data shifts down one beat per W transfer
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      entry_data_d[e] = entry_data_q[e];
      if (pop_pending_q && (alloc_ptr_q == 1'(e))) begin
        entry_data_d[e] = pop_data[pop_ring_q];
      end else if (w_fire && (w_ptr_q == 1'(e))) begin
        entry_data_d[e] = entry_data_q[e] >> AxiDataW;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_aw_done_q <= '0;
      entry_aw_sent_q <= '0;
      entry_ring_q <= '{default: RingMeas};
      entry_addr_q <= '0;
      alloc_ptr_q <= 1'b0;
      aw_ptr_q <= 1'b0;
      aw_sent_ptr_q <= 1'b0;
      aw_port_fire_q <= 1'b0;
      w_ptr_q <= 1'b0;
      beat_q <= '0;
      pop_pending_q <= 1'b0;
      pop_ring_q <= RingMeas;
      last_grant_q <= RingMeas;
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      pop_pending_q <= grant_valid;
      if (grant_valid) begin
        pop_ring_q   <= grant;
        last_grant_q <= grant;
      end
      if (pop_pending_q) begin
        alloc_ptr_q <= !alloc_ptr_q;
      end
      entry_valid_q <= entry_valid_d;
      entry_aw_done_q <= entry_aw_done_d;
      entry_aw_sent_q <= entry_aw_sent_d;
      entry_ring_q <= entry_ring_d;
      entry_addr_q <= entry_addr_d;
      aw_ptr_q <= aw_ptr_d;
      aw_sent_ptr_q <= aw_sent_ptr_d;
      aw_port_fire_q <= m_axi_awvalid_o && m_axi_awready_i;
      w_ptr_q <= w_ptr_d;
      beat_q <= beat_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_data_q <= entry_data_d;
  end

  // slice inputs, registered from the next state so every handshake keeps its cycle
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      awid_q <= '0;
      awaddr_q <= '0;
      wvalid_q <= 1'b0;
      wlast_q <= 1'b0;
    end else begin
      awvalid_q <= entry_valid_d[aw_ptr_d] && !entry_aw_done_d[aw_ptr_d];
      awid_q <= AxiIdW'(entry_ring_d[aw_ptr_d]);
      awaddr_q <= entry_addr_d[aw_ptr_d];
      wvalid_q <= entry_valid_d[w_ptr_d] && entry_aw_sent_d[w_ptr_d];
      wlast_q <= (32'(beat_d) == BeatsPerRecord - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    wdata_q <= entry_data_d[w_ptr_d][AxiDataW-1:0];
  end

  // output slices
  // The slices keep the port's ready out of the burst buffer's next state.
  // They add one cycle to AW and W, and AW can run one burst further ahead.
  hwk_dma_slice #(
      .Width(AxiIdW + AxiAddrW)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (awvalid_q),
      .in_ready_o (aw_slice_ready),
      .in_data_i  ({awid_q, awaddr_q}),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o ({m_axi_awid_o, m_axi_awaddr_o})
  );

  hwk_dma_slice #(
      .Width(AxiDataW + 1)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (wvalid_q),
      .in_ready_o (w_slice_ready),
      .in_data_i  ({wdata_q, wlast_q}),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o ({m_axi_wdata_o, m_axi_wlast_o})
  );

  // write channels
  assign m_axi_awlen_o   = BurstLen;
  assign m_axi_awsize_o  = BurstSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheBufferable;
  assign m_axi_awprot_o  = '0;
  assign m_axi_wstrb_o   = '1;

  // responses, one id per ring
  // the response is registered at the port and its id decoded behind the register, because the
  // port's input delay leaves no room for the ring's drop and index logic in the same cycle;
  // bready stays high, so nothing is lost
  logic              b_valid_q;
  logic [AxiIdW-1:0] b_id_q;
  logic              b_error_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_error_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && bready_q;
      b_id_q    <= m_axi_bid_i;
      b_error_q <= m_axi_bresp_i[1];
    end
  end

  assign m_axi_bready_o = bready_q;
  assign b_error = b_error_q;
  assign b_valid[RingMeas] = b_valid_q && (b_id_q == AxiIdW'(RingMeas));
  assign b_valid[RingAcq] = b_valid_q && (b_id_q == AxiIdW'(RingAcq));

  // protocol checks
  logic [BeatW-1:0] check_beat_q;
  logic [      2:0] aw_ahead_q;
  logic             port_aw_fire;
  logic             port_w_fire;

  assign port_aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign port_w_fire  = m_axi_wvalid_o && m_axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      check_beat_q <= '0;
      aw_ahead_q   <= '0;
    end else begin
      if (port_w_fire) begin
        check_beat_q <= check_beat_q + 1'b1;
      end
      aw_ahead_q <= aw_ahead_q + 3'(port_aw_fire) - 3'(port_w_fire && m_axi_wlast_o);
    end
  end

  logic [AxiIdW+AxiAddrW+19:0] aw_payload;
  logic [        AxiDataW+8:0] w_payload;
  logic                        b_fire;
  logic                        aw_wait;
  logic                        w_wait;
  logic                        w_last_due;

  assign aw_payload = {
    m_axi_awid_o,
    m_axi_awaddr_o,
    m_axi_awlen_o,
    m_axi_awsize_o,
    m_axi_awburst_o,
    m_axi_awcache_o,
    m_axi_awprot_o
  };
  assign w_payload = {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o};
  assign b_fire = m_axi_bvalid_i && bready_q;
  assign aw_wait = m_axi_awvalid_o && !m_axi_awready_i;
  assign w_wait = m_axi_wvalid_o && !m_axi_wready_i;
  assign w_last_due = (32'(check_beat_q) == BeatsPerRecord - 1);

  `HWK_ASSERT(aw_hold_a, aw_wait |=> m_axi_awvalid_o && $stable(aw_payload), clk_i, rst_ni)
  `HWK_ASSERT(w_hold_a, w_wait |=> m_axi_wvalid_o && $stable(w_payload), clk_i, rst_ni)
  `HWK_ASSERT(wlast_on_beat8_a, m_axi_wvalid_o |-> (m_axi_wlast_o == w_last_due), clk_i, rst_ni)
  `HWK_ASSERT(w_after_aw_a, m_axi_wvalid_o |-> (aw_ahead_q != '0), clk_i, rst_ni)
  `HWK_ASSERT(aw_ahead_bound_a, 32'(aw_ahead_q) <= NumEntries + 1, clk_i, rst_ni)
  `HWK_ASSERT(aw_aligned_a, m_axi_awvalid_o |-> (m_axi_awaddr_o[5:0] == '0), clk_i, rst_ni)
  `HWK_ASSERT(b_known_id_a, b_fire |-> (32'(m_axi_bid_i) < NumRings), clk_i, rst_ni)
  `HWK_ASSERT(b_no_exokay_a, b_fire |-> (m_axi_bresp_i != RespExOkay), clk_i, rst_ni)
  `HWK_ASSERT(one_pop_a, !(pop[RingMeas] && pop[RingAcq]), clk_i, rst_ni)
  `HWK_ASSERT(one_response_a, $onehot0({miss_rsp_q, ring_rsp_valid}), clk_i, rst_ni)
  `HWK_ASSERT(answer_in_three_a, reg_req_i.valid |-> ##3 reg_rsp_o.ready, clk_i, rst_ni)
  `HWK_ASSERT(aw_mirror_a, awvalid_q == (entry_valid_q[aw_ptr_q] && !entry_aw_done_q[aw_ptr_q]),
              clk_i, rst_ni)
  `HWK_ASSERT(w_mirror_a, wvalid_q == (entry_valid_q[w_ptr_q] && entry_aw_sent_q[w_ptr_q]), clk_i,
              rst_ni)
  `HWK_ASSERT_KNOWN(aw_valid_known_a, m_axi_awvalid_o, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(w_valid_known_a, m_axi_wvalid_o, clk_i, rst_ni)

endmodule
