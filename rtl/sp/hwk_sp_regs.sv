`include "hwk_assert.svh"

module hwk_sp_regs
  import hwk_pkg::*;
  import hwk_sp_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  reg_req_t                   reg_req_i,
    output reg_rsp_t                   reg_rsp_o,
    input  logic                       overflow_event_i,
    input  logic                       loss_event_i,
    output logic                       sample_loss_o,
    output logic                       hist_enable_o,
    output logic       [  WindowW-1:0] hist_window_o,
    output logic       [BinIndexW-1:0] view_bin_o,
    input  bin_count_t                 view_count_i,
    input  logic       [         31:0] hist_seq_i
);

  logic                   overflow_q;
  logic                   loss_q;
  logic                   enable_q;
  logic     [WindowW-1:0] window_q;
  reg_rsp_t               rsp_q;
  reg_rsp_t               rsp;
  logic                   clear_overflow;
  logic                   clear_loss;
  logic                   window_write;
  logic                   enable_write;
  logic                   bin_access;
  logic                   unused_strobe;
  reg_req_t               req_q;

  // partial strobes never get here
  assign unused_strobe = ^req_q.wstrb;

  // Every access works on the registered request, because the decode, range
  // check and bin view behind it do not fit the input budget. The bus allows
  // the extra cycle. A status clear therefore meets the events of the cycle
  // after the request arrives.
  assign clear_overflow = req_q.valid && req_q.write && (req_q.addr == AddrSpStatus)
      && req_q.wdata[0];
  assign clear_loss = req_q.valid && req_q.write && (req_q.addr == AddrSpStatus) && req_q.wdata[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= reg_req_i;
    end
  end

  assign bin_access = (req_q.addr >= AddrHistBin) && (req_q.addr < AddrHistBin + 16'(4 * NumBins));
  assign view_bin_o = req_q.addr[BinIndexW+1:2];

  // decode
  always_comb begin
    rsp = '{ready: req_q.valid, error: 1'b0, rdata: '0};
    window_write = 1'b0;
    enable_write = 1'b0;
    if (req_q.addr == AddrSpStatus) begin
      rsp.rdata = {30'h0, loss_q, overflow_q};
    end else if (req_q.addr == AddrHistWindow) begin
      rsp.rdata = 32'(window_q);
      if (req_q.write) begin
        if (req_q.wdata < 32'(WindowMin) || req_q.wdata > 32'(WindowMax)) begin
          rsp.error = 1'b1;
        end else begin
          window_write = req_q.valid;
        end
      end
    end else if (req_q.addr == AddrHistCtrl) begin
      rsp.rdata = {31'h0, enable_q};
      enable_write = req_q.valid && req_q.write;
    end else if (req_q.addr == AddrHistSeq) begin
      rsp.rdata = hist_seq_i;
      rsp.error = req_q.write;
    end else if (bin_access) begin
      rsp.rdata = 32'(view_count_i);
      rsp.error = req_q.write;
    end else begin
      rsp.error = 1'b1;
    end
    if (rsp.error || req_q.write) begin
      rsp.rdata = '0;
    end
  end

  // a clear and a new event in one cycle leave the flag set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
      loss_q <= 1'b0;
      enable_q <= 1'b0;
      window_q <= WindowDefault;
      rsp_q <= '0;
    end else begin
      overflow_q <= (overflow_q && !clear_overflow) || overflow_event_i;
      loss_q <= (loss_q && !clear_loss) || loss_event_i || overflow_event_i;
      if (enable_write) begin
        enable_q <= req_q.wdata[0];
      end
      if (window_write) begin
        window_q <= req_q.wdata[WindowW-1:0];
      end
      rsp_q <= rsp;
      if (!req_q.valid) begin
        rsp_q <= '0;
      end
    end
  end

  assign reg_rsp_o = rsp_q;
  assign sample_loss_o = loss_q;
  assign hist_enable_o = enable_q;
  assign hist_window_o = window_q;

  `HWK_ASSERT(answer_once_a, reg_req_i.valid |=> ##1 reg_rsp_o.ready, clk_i, rst_ni)
  `HWK_ASSERT(no_overlap_a, reg_req_i.valid |-> !reg_rsp_o.ready, clk_i, rst_ni)

endmodule
