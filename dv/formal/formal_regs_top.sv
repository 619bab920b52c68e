module formal_regs_top
  import hwk_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic          [                 15:0] awaddr_i,
    input logic                                  awvalid_i,
    input logic          [                 31:0] wdata_i,
    input logic          [                  3:0] wstrb_i,
    input logic                                  wvalid_i,
    input logic                                  bready_i,
    input logic          [                 15:0] araddr_i,
    input logic                                  arvalid_i,
    input logic                                  rready_i,
    input reg_rsp_t      [    NumRegTargets-1:0] target_rsp_i,
    input irq_vec_t                              irq_events_i,
    input sample_index_t                         sample_index_i,
    input block_t                                round_i
);

  logic                         awready;
  logic                         wready;
  logic     [              1:0] bresp;
  logic                         bvalid;
  logic                         arready;
  logic     [             31:0] rdata;
  logic     [              1:0] rresp;
  logic                         rvalid;
  reg_req_t [NumRegTargets-1:0] target_req;
  logic                         irq;

  hwk_regs_top dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (awaddr_i),
      .s_axil_awprot_i (3'b000),
      .s_axil_awvalid_i(awvalid_i),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata_i),
      .s_axil_wstrb_i  (wstrb_i),
      .s_axil_wvalid_i (wvalid_i),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready_i),
      .s_axil_araddr_i (araddr_i),
      .s_axil_arprot_i (3'b000),
      .s_axil_arvalid_i(arvalid_i),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready_i),
      .target_req_o    (target_req),
      .target_rsp_i    (target_rsp_i),
      .irq_events_i    (irq_events_i),
      .irq_o           (irq),
      .sample_index_i  (sample_index_i),
      .round_i         (round_i)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_ni);
  end

  // a target answers once, after the cycle it was asked in
  logic [NumRegTargets-1:0] asked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumRegTargets; t++) begin
        if (target_req[t].valid) begin
          asked_q[t] <= 1'b1;
        end else if (target_rsp_i[t].ready) begin
          asked_q[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumRegTargets; t++) begin
      assume (!target_rsp_i[t].ready || asked_q[t]);
    end
  end

  // requests accepted and not yet answered
  logic       aw_take;
  logic       w_take;
  logic       ar_take;
  logic       b_fire;
  logic       r_fire;
  logic       waiting;
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  logic [1:0] own_wait_q;

  assign aw_take = awvalid_i && awready;
  assign w_take = wvalid_i && wready;
  assign ar_take = arvalid_i && arready;
  assign b_fire = bvalid && bready_i;
  assign r_fire = rvalid && rready_i;
  assign waiting = (((aw_open_q != '0) && (w_open_q != '0)) || (ar_open_q != '0)) && !bvalid
      && !rvalid && (asked_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q  <= '0;
      w_open_q   <= '0;
      ar_open_q  <= '0;
      own_wait_q <= '0;
    end else begin
      aw_open_q  <= aw_open_q + 2'(aw_take) - 2'(b_fire);
      w_open_q   <= w_open_q + 2'(w_take) - 2'(b_fire);
      ar_open_q  <= ar_open_q + 2'(ar_take) - 2'(r_fire);
      own_wait_q <= waiting ? own_wait_q + 2'(own_wait_q != 2'd3) : '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!bvalid || ((aw_open_q != '0) && (w_open_q != '0)));
      assert (!rvalid || (ar_open_q != '0));
      assert ((aw_open_q <= 2'd2) && (w_open_q <= 2'd2) && (ar_open_q <= 2'd2));
      assert (own_wait_q <= 2'd2);
    end
  end

endmodule
