`include "hwk_assert.svh"

module hwk_regs_top
  import hwk_pkg::*;
  import hwk_regs_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic          [             15:0] s_axil_awaddr_i,
    input  logic          [              2:0] s_axil_awprot_i,
    input  logic                              s_axil_awvalid_i,
    output logic                              s_axil_awready_o,
    input  logic          [             31:0] s_axil_wdata_i,
    input  logic          [              3:0] s_axil_wstrb_i,
    input  logic                              s_axil_wvalid_i,
    output logic                              s_axil_wready_o,
    output logic          [              1:0] s_axil_bresp_o,
    output logic                              s_axil_bvalid_o,
    input  logic                              s_axil_bready_i,
    input  logic          [             15:0] s_axil_araddr_i,
    input  logic          [              2:0] s_axil_arprot_i,
    input  logic                              s_axil_arvalid_i,
    output logic                              s_axil_arready_o,
    output logic          [             31:0] s_axil_rdata_o,
    output logic          [              1:0] s_axil_rresp_o,
    output logic                              s_axil_rvalid_o,
    input  logic                              s_axil_rready_i,
    output reg_req_t      [NumRegTargets-1:0] target_req_o,
    input  reg_rsp_t      [NumRegTargets-1:0] target_rsp_i,
    input  irq_vec_t                          irq_events_i,
    output logic                              irq_o,
    input  sample_index_t                     sample_index_i,
    input  block_t                            round_i
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  // accepted channels
  logic                         up_q;
  logic                         aw_held_q;
  logic          [RegAddrW-1:0] aw_addr_q;
  logic                         w_held_q;
  logic          [        31:0] w_data_q;
  logic          [         3:0] w_strb_q;
  logic                         ar_held_q;
  logic          [RegAddrW-1:0] ar_addr_q;
  logic                         read_older_q;
  logic                         ar_taken_q;
  logic                         aw_held_d;
  logic                         w_held_d;
  logic                         ar_held_d;
  logic                         read_older_d;
  logic                         read_older;
  logic                         aw_take;
  logic                         w_take;
  logic                         ar_take;
  logic                         awready_q;
  logic                         wready_q;
  logic                         arready_q;

  // request in service
  logic                         busy_q;
  logic                         busy_d;
  logic                         issue_q;
  access_kind_e                 kind_q;
  reg_target_e                  target_q;
  logic                         write_q;
  logic          [RegAddrW-1:0] addr_q;
  logic          [         7:0] local_addr_q;
  logic          [        31:0] wdata_q;
  logic          [         3:0] wstrb_q;
  logic                         can_issue;
  logic                         issue_write;
  logic                         issue_read;
  logic                         issue;
  decode_t                      issue_decode;
  logic          [RegAddrW-1:0] issue_addr;
  logic                         issue_bad;
  logic                         req_valid_q    [NumRegTargets];

  // answer and responses
  logic                         done;
  logic                         done_error;
  logic          [        31:0] done_rdata;
  logic                         bvalid_q;
  logic          [         1:0] bresp_q;
  logic                         rvalid_q;
  logic          [         1:0] rresp_q;
  logic          [        31:0] rdata_q;
  reg_rsp_t                     target_rsp;
  reg_rsp_t                     target_rsp_q   [NumRegTargets];

  // local registers
  irq_vec_t                     irq_status_q;
  irq_vec_t                     irq_status_d;
  irq_vec_t                     irq_enable_q;
  irq_vec_t                     irq_enable_d;
  irq_vec_t                     irq_clear;
  logic                         irq_q;
  sample_index_t                sample_index_q;
  block_t                       round_q;
  logic                         capture_index;
  logic                         capture_round;
  logic                         local_access;
  logic                         local_error;
  logic          [        31:0] local_rdata;

  // channel acceptance
  assign s_axil_awready_o = awready_q;
  assign s_axil_wready_o = wready_q;
  assign s_axil_arready_o = arready_q;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;

  // issue order: oldest complete request, write first on a tie
  // The age of a read is settled in the cycle after its AR transfer from the
  // held flags, so no valid input reaches the arbitration. The order is the
  // same as if it were settled in the cycle of the transfer.
  assign read_older = ar_taken_q ? !(aw_held_q && w_held_q) : read_older_q;
  assign can_issue = !busy_q && !bvalid_q && !rvalid_q;
  assign issue_write = can_issue && aw_held_q && w_held_q && !(ar_held_q && read_older);
  assign issue_read = can_issue && ar_held_q && !issue_write;
  assign issue = issue_write || issue_read;
  assign issue_addr = issue_write ? aw_addr_q : ar_addr_q;
  assign issue_decode = decode(issue_addr);
  assign issue_bad = (issue_addr[1:0] != 2'b00) || (issue_write && (w_strb_q != 4'hF));

  always_comb begin
    aw_held_d = (aw_held_q && !issue_write) || aw_take;
    w_held_d = (w_held_q && !issue_write) || w_take;
    ar_held_d = (ar_held_q && !issue_read) || ar_take;
    read_older_d = issue_write || read_older;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
      awready_q <= 1'b0;
      wready_q <= 1'b0;
      arready_q <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      ar_held_q <= 1'b0;
      read_older_q <= 1'b0;
      ar_taken_q <= 1'b0;
      aw_addr_q <= '0;
      w_data_q <= '0;
      w_strb_q <= '0;
      ar_addr_q <= '0;
    end else begin
      up_q <= 1'b1;
      awready_q <= !aw_held_d;
      wready_q <= !w_held_d;
      arready_q <= !ar_held_d;
      aw_held_q <= aw_held_d;
      w_held_q <= w_held_d;
      ar_held_q <= ar_held_d;
      read_older_q <= read_older_d;
      ar_taken_q <= ar_take;
      // An empty channel register loads in every cycle, so the valid inputs
      // stay off the load enables. The enables come from the held flags
      // rather than the ready registers, which drive only their ports.
      if (!aw_held_q) begin
        aw_addr_q <= s_axil_awaddr_i;
      end
      if (!w_held_q) begin
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      if (!ar_held_q) begin
        ar_addr_q <= s_axil_araddr_i;
      end
    end
  end

  // request in service
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      kind_q <= KindError;
      target_q <= RegSched;
      write_q <= 1'b0;
      addr_q <= '0;
      local_addr_q <= '0;
      wdata_q <= '0;
      wstrb_q <= '0;
    end else begin
      issue_q <= issue;
      if (issue) begin
        kind_q   <= issue_bad ? KindError : issue_decode.kind;
        target_q <= issue_decode.target;
        write_q  <= issue_write;
        addr_q   <= issue_addr;
        wdata_q  <= issue_write ? w_data_q : '0;
        wstrb_q  <= issue_write ? w_strb_q : '0;
      end
      // A copy of the address for the local decode leaves addr_q to the
      // outputs. It loads on local accesses only, so synthesis does not merge
      // it back into addr_q.
      if (issue && (issue_decode.kind == KindLocal)) begin
        local_addr_q <= issue_addr[7:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= '{default: 1'b0};
    end else begin
      for (int unsigned t = 0; t < NumRegTargets; t++) begin
        req_valid_q[t] <= issue && !issue_bad && (issue_decode.kind == KindTarget) &&
            (issue_decode.target == reg_target_e'(t));
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumRegTargets; t++) begin
      target_req_o[t].valid = req_valid_q[t];
      target_req_o[t].write = write_q;
      target_req_o[t].addr  = addr_q;
      target_req_o[t].wdata = wdata_q;
      target_req_o[t].wstrb = wstrb_q;
    end
  end

  // Every answer is registered at the port and selected afterwards, because
  // the input budget leaves no room for the select.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      target_rsp_q <= '{default: '0};
    end else begin
      for (int unsigned t = 0; t < NumRegTargets; t++) begin
        target_rsp_q[t] <= target_rsp_i[t];
      end
    end
  end

  always_comb begin
    target_rsp = '0;
    for (int unsigned t = 0; t < NumRegTargets; t++) begin
      if (target_q == reg_target_e'(t)) begin
        target_rsp = target_rsp_q[t];
      end
    end
  end

  // local registers, served in the cycle after issue
  // The sample index and the round are captured at issue, not read at the
  // port when served, so they reach only a load enable. A read returns the
  // value of the cycle before it is served.
  assign capture_index = issue_read && (ar_addr_q == RegAddrW'(LocalSampleIndexLo));
  assign capture_round = issue_read && (ar_addr_q == RegAddrW'(LocalRoundLo));
  assign local_access  = issue_q && (kind_q == KindLocal);

  always_comb begin
    local_error = 1'b0;
    local_rdata = '0;
    irq_clear = '0;
    irq_enable_d = irq_enable_q;
    case (local_reg_e'(local_addr_q))
      LocalId: begin
        local_rdata = IdValue;
        local_error = write_q;
      end
      LocalIrqStatus: begin
        local_rdata = 32'(irq_status_q);
        irq_clear   = (local_access && write_q) ? wdata_q[IrqW-1:0] : '0;
      end
      LocalIrqEnable: begin
        local_rdata = 32'(irq_enable_q);
        if (write_q) begin
          irq_enable_d = wdata_q[IrqW-1:0];
        end
      end
      LocalSampleIndexLo: begin
        local_rdata = sample_index_q[31:0];
        local_error = write_q;
      end
      LocalSampleIndexHi: begin
        local_rdata = sample_index_q[63:32];
        local_error = write_q;
      end
      LocalRoundLo: begin
        local_rdata = round_q[31:0];
        local_error = write_q;
      end
      LocalRoundHi: begin
        local_rdata = 32'(round_q[BlockW-1:32]);
        local_error = write_q;
      end
      default: begin
        local_error = 1'b1;
      end
    endcase
    if (local_error || write_q) begin
      local_rdata = '0;
    end
  end

  // a clear and a new event in one cycle leave the cause set
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_events_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      sample_index_q <= '0;
      round_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= |(irq_status_q & irq_enable_q);
      if (local_access) begin
        irq_enable_q <= irq_enable_d;
      end
      if (capture_index) begin
        sample_index_q <= sample_index_i;
      end
      if (capture_round) begin
        round_q <= round_i;
      end
    end
  end

  assign irq_o = irq_q;

  // answer of the request in service
  always_comb begin
    done = 1'b0;
    done_error = 1'b0;
    done_rdata = '0;
    if (local_access) begin
      done = 1'b1;
      done_error = local_error;
      done_rdata = local_rdata;
    end else if (issue_q && (kind_q == KindError)) begin
      done = 1'b1;
      done_error = 1'b1;
    end else if (busy_q && !issue_q && (kind_q == KindTarget) && target_rsp.ready) begin
      done = 1'b1;
      done_error = target_rsp.error;
      done_rdata = target_rsp.error ? '0 : target_rsp.rdata;
    end
  end

  always_comb begin
    busy_d = busy_q;
    if (issue) begin
      busy_d = 1'b1;
    end else if (done) begin
      busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
      rvalid_q <= 1'b0;
      rresp_q  <= RespOkay;
      rdata_q  <= '0;
    end else begin
      busy_q <= busy_d;
      if (done && write_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= done_error ? RespSlvErr : RespOkay;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
      if (done && !write_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= done_error ? RespSlvErr : RespOkay;
        rdata_q  <= done_rdata;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = bresp_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o  = rresp_q;
  assign s_axil_rdata_o  = rdata_q;

  for (genvar t = 0; t < NumRegTargets; t++) begin : g_target_check
    logic asked;
    assign asked = busy_q && !issue_q && (kind_q == KindTarget) && (target_q == reg_target_e'(t));
    `HWK_ASSERT(rsp_only_when_asked_a, target_rsp_i[t].ready |-> asked, clk_i, rst_ni)
  end

  `HWK_ASSERT(one_request_a, issue |-> !busy_q, clk_i, rst_ni)
  `HWK_ASSERT(ready_mirror_a, up_q |-> s_axil_awready_o != aw_held_q, clk_i, rst_ni)
  `HWK_ASSERT(w_ready_mirror_a, up_q |-> s_axil_wready_o != w_held_q, clk_i, rst_ni)
  `HWK_ASSERT(ar_ready_mirror_a, up_q |-> s_axil_arready_o != ar_held_q, clk_i, rst_ni)
  `HWK_ASSERT(read_taken_a, ar_taken_q |-> ar_held_q, clk_i, rst_ni)
  `HWK_ASSERT(b_hold_a, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable
                        (s_axil_bresp_o), clk_i, rst_ni)
  `HWK_ASSERT(r_hold_a, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                        (s_axil_rdata_o) && $stable(s_axil_rresp_o), clk_i, rst_ni)
  `HWK_ASSERT(aw_stable_a, aw_held_q && !issue_write |=> $stable(aw_addr_q), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ctrl_known_a, {busy_q, issue_q, bvalid_q, rvalid_q, irq_q}, clk_i, rst_ni)

  // response accounting
  logic       b_fire;
  logic       r_fire;
  logic       target_asked;
  logic       target_answer;
  logic       request_open;
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  logic       target_wait_q;
  logic [1:0] own_wait_q;

  assign b_fire = s_axil_bvalid_o && s_axil_bready_i;
  assign r_fire = s_axil_rvalid_o && s_axil_rready_i;

  always_comb begin
    target_asked  = 1'b0;
    target_answer = 1'b0;
    for (int unsigned t = 0; t < NumRegTargets; t++) begin
      target_asked  = target_asked || target_req_o[t].valid;
      target_answer = target_answer || target_rsp_i[t].ready;
    end
  end

  assign request_open = ((aw_open_q != '0) && (w_open_q != '0)) || (ar_open_q != '0);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q <= '0;
      ar_open_q <= '0;
      target_wait_q <= 1'b0;
      own_wait_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_take) - 2'(b_fire);
      w_open_q  <= w_open_q + 2'(w_take) - 2'(b_fire);
      ar_open_q <= ar_open_q + 2'(ar_take) - 2'(r_fire);
      if (target_asked) begin
        target_wait_q <= 1'b1;
      end else if (target_answer) begin
        target_wait_q <= 1'b0;
      end
      if (request_open && !s_axil_bvalid_o && !s_axil_rvalid_o && !target_wait_q) begin
        own_wait_q <= own_wait_q + 2'(own_wait_q != 2'd3);
      end else begin
        own_wait_q <= '0;
      end
    end
  end

  `HWK_ASSERT(b_for_write_a, s_axil_bvalid_o |-> (aw_open_q != '0) && (w_open_q != '0), clk_i,
              rst_ni)
  `HWK_ASSERT(r_for_read_a, s_axil_rvalid_o |-> (ar_open_q != '0), clk_i, rst_ni)
  `HWK_ASSERT(open_bound_a, (aw_open_q <= 2'd2) && (w_open_q <= 2'd2) && (ar_open_q <= 2'd2),
              clk_i, rst_ni)
  `HWK_ASSERT(answer_bound_a, own_wait_q <= 2'd2, clk_i, rst_ni)

endmodule
