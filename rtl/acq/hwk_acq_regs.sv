`include "hwk_assert.svh"

module hwk_acq_regs
  import hwk_pkg::*;
  import hwk_acq_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  reg_req_t                         reg_req_i,
    output reg_rsp_t                         reg_rsp_o,
    output reg_req_t                         snap_reg_req_o,
    input  reg_rsp_t                         snap_reg_rsp_i,
    input  logic         [              1:0] snap_ready_i,
    input  logic                             busy_i,
    input  prn_t                             prn_i,
    input  logic                             done_i,
    input  logic                             rec_valid_i,
    input  record_t                          rec_i,
    input  logic         [NumL1Channels-1:0] latch_held_i,
    output logic                             latch_rd_valid_o,
    output channel_t                         latch_rd_chan_o,
    input  logic                             latch_rd_done_i,
    input  latch_t                           latch_rd_data_i,
    output logic                             start_o,
    output acq_request_t                     req_o,
    output logic         [             31:0] count_o
);

  localparam logic [31:0] SchedMask = 32'h07FF_07FF;
  localparam logic [31:0] CmWindowMask = 32'h000F_3FFF;
  localparam logic [31:0] CmSourceMask = 32'h0000_1F01;

  acq_request_t req_q;
  logic [31:0] count_q;
  logic [31:0] cycles_q;
  logic [31:0] cycles_run_q;
  record_t result_q;
  logic local_valid;
  logic full_word;
  logic write_ok;
  logic write_error;
  logic read_error;
  logic [31:0] read_data;
  logic start_ok;
  logic one_prn;
  logic rsp_valid_q;
  logic rsp_error_q;
  logic [31:0] rsp_rdata_q;
  logic [31:0] wdata;
  logic in_result;
  logic in_latch;
  logic latch_read;
  logic latch_wait_q;
  logic [3:0] latch_word_q;

  // latch view word k of one channel
  function automatic logic [31:0] latch_word(latch_t entry, logic [3:0] k);
    unique case (k)
      4'd0: return entry.sample[31:0];
      4'd1: return entry.sample[63:32];
      4'd2: return entry.nco.carr_frac;
      4'd3: return entry.nco.carr_int;
      4'd4: return entry.nco.code_frac;
      4'd5:
      return {1'b0, entry.nco.aid_rem, 1'b0, entry.nco.code_period, 1'b0, entry.nco.code_chip};
      4'd6: return entry.rates.carr_rate;
      4'd7: return entry.rates.code_rate;
      4'd8: return entry.rates.aid_q;
      4'd9: return {19'h0, entry.rates.int_len, entry.rates.aid_en, entry.rates.aid_r};
      4'd10: return {15'h0, entry.kind, 2'h0, entry.chan, entry.gen};
      default: return '0;
    endcase
  endfunction

  assign wdata = reg_req_i.wdata;
  assign local_valid = reg_req_i.valid && (reg_req_i.addr > SnapRegEnd);
  assign full_word = (reg_req_i.addr[1:0] == 2'b00)
                  && (!reg_req_i.write || (reg_req_i.wstrb == 4'hF));
  assign in_result = (reg_req_i.addr >= AcqResultAddr) && (reg_req_i.addr <= AcqResultEnd);
  assign in_latch = (reg_req_i.addr >= AcqLatchAddr) && (reg_req_i.addr <= AcqLatchEnd);
  assign latch_read = local_valid && !reg_req_i.write && full_word && in_latch;
  assign latch_rd_valid_o = latch_read;
  assign latch_rd_chan_o = channel_t'((reg_req_i.addr - AcqLatchAddr) >> 6);
  assign one_prn = ((req_q.prns & (req_q.prns - 1'b1)) == '0);
  assign start_ok = !busy_i && ((req_q.band == BandL2) == req_q.code_cm)
                 && snap_ready_i[req_q.band] && (req_q.prns != '0) && (!req_q.code_cm || one_prn);

  // snapshot decimator range
  always_comb begin
    snap_reg_req_o = reg_req_i;
    snap_reg_req_o.valid = reg_req_i.valid && (reg_req_i.addr <= SnapRegEnd);
  end

  // write checks
  always_comb begin
    write_error = 1'b1;
    if (full_word) begin
      unique case (reg_req_i.addr)
        AcqStartAddr: write_error = (wdata > 32'd1) || (wdata[0] && !start_ok);
        AcqModeAddr: write_error = busy_i || (wdata > 32'd3);
        AcqPrnsAddr, AcqCentreAddr, AcqStepAddr: write_error = busy_i;
        AcqBinsAddr: write_error = busy_i || (wdata == '0) || (wdata > MaxBins);
        AcqLengthAddr: write_error = busy_i || (wdata == '0) || (wdata > MaxMs);
        AcqSchedAddr: write_error = busy_i || ((wdata & ~SchedMask) != '0);
        AcqShiftAddr: write_error = busy_i || (wdata > 32'd31);
        AcqCmWindowAddr:
        write_error = busy_i || ((wdata & ~CmWindowMask) != '0)
                   || (wdata[CmChipW-1:0] > CmChipW'(CmLastChip))
                   || (wdata[16+:CmWidthW] > CmWidthW'(CmMaxWidthLog));
        AcqCmSourceAddr:
        write_error = busy_i || ((wdata & ~CmSourceMask) != '0)
                   || (wdata[8+:5] >= 5'(NumL1Channels));
        AcqCmStateAddr: write_error = busy_i || (wdata[31:LfsrW] != '0);
        default: write_error = 1'b1;
      endcase
    end
  end

  assign write_ok = local_valid && reg_req_i.write && !write_error;
  assign start_o  = write_ok && (reg_req_i.addr == AcqStartAddr) && wdata[0];

  // read mux
  always_comb begin
    read_error = !full_word;
    read_data  = '0;
    if (in_result) begin
      read_data = result_q[32*reg_req_i.addr[5:2]+:32];
    end else if (in_latch) begin
      read_data = '0;
    end else begin
      unique case (reg_req_i.addr)
        AcqStartAddr: read_data = '0;
        AcqModeAddr: read_data = {30'h0, req_q.code_cm, req_q.band};
        AcqPrnsAddr: read_data = req_q.prns;
        AcqCentreAddr: read_data = req_q.centre;
        AcqStepAddr: read_data = req_q.step;
        AcqBinsAddr: read_data = 32'(req_q.bin_count);
        AcqLengthAddr: read_data = 32'(req_q.ms);
        AcqSchedAddr: read_data = {5'h0, req_q.sched_inv, 5'h0, req_q.sched_fwd};
        AcqShiftAddr: read_data = 32'(req_q.prod_shift);
        AcqStatusAddr: read_data = {18'h0, prn_i, 7'h0, busy_i};
        AcqCountAddr: read_data = count_q;
        AcqCyclesAddr: read_data = cycles_q;
        AcqLatchHeldAddr: read_data = 32'(latch_held_i);
        AcqCmWindowAddr: read_data = {12'h0, req_q.cm_width, 2'h0, req_q.cm_start};
        AcqCmSourceAddr: read_data = {19'h0, req_q.cm_chan, 7'h0, req_q.cm_from_l1};
        AcqCmStateAddr: read_data = 32'(req_q.cm_state);
        default: read_error = 1'b1;
      endcase
    end
  end

  // request registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '{
          band: BandL1,
          code_cm: 1'b0,
          prns: '0,
          centre: '0,
          step: StepReset,
          bin_count: bin_t'(BinsReset),
          ms: ms_t'(MsReset),
          sched_fwd: SchedFwdReset,
          sched_inv: SchedInvReset,
          prod_shift: ProdShiftReset,
          cm_start: '0,
          cm_width: CmWidthReset,
          cm_from_l1: 1'b0,
          cm_chan: '0,
          cm_state: '0
      };
    end else if (write_ok) begin
      unique case (reg_req_i.addr)
        AcqModeAddr: begin
          req_q.band <= band_e'(wdata[0]);
          req_q.code_cm <= wdata[1];
        end
        AcqPrnsAddr: req_q.prns <= wdata;
        AcqCentreAddr: req_q.centre <= wdata;
        AcqStepAddr: req_q.step <= wdata;
        AcqBinsAddr: req_q.bin_count <= bin_t'(wdata);
        AcqLengthAddr: req_q.ms <= ms_t'(wdata);
        AcqSchedAddr: begin
          req_q.sched_fwd <= wdata[FftStages-1:0];
          req_q.sched_inv <= wdata[16+:FftStages];
        end
        AcqShiftAddr: req_q.prod_shift <= shift_t'(wdata);
        AcqCmWindowAddr: begin
          req_q.cm_start <= wdata[CmChipW-1:0];
          req_q.cm_width <= wdata[16+:CmWidthW];
        end
        AcqCmSourceAddr: begin
          req_q.cm_from_l1 <= wdata[0];
          req_q.cm_chan <= l1_chan_t'(wdata[12:8]);
        end
        AcqCmStateAddr: req_q.cm_state <= wdata[LfsrW-1:0];
        default: ;
      endcase
    end
  end

  // counters and result view
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      cycles_q <= '0;
      cycles_run_q <= '0;
      result_q <= '0;
    end else begin
      if (start_o) begin
        cycles_run_q <= 32'd1;
      end else if (busy_i && cycles_run_q != '1) begin
        cycles_run_q <= cycles_run_q + 1'b1;
      end
      if (done_i) begin
        count_q  <= count_q + 1'b1;
        cycles_q <= cycles_run_q;
      end
      if (rec_valid_i) begin
        result_q <= rec_i;
      end
    end
  end

  // local response one cycle after the request, or after the latch store has answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      rsp_error_q  <= 1'b0;
      rsp_rdata_q  <= '0;
      latch_wait_q <= 1'b0;
      latch_word_q <= '0;
    end else begin
      if (latch_read) begin
        latch_wait_q <= 1'b1;
        latch_word_q <= reg_req_i.addr[5:2];
      end else if (latch_rd_done_i) begin
        latch_wait_q <= 1'b0;
      end
      if (latch_wait_q && latch_rd_done_i) begin
        rsp_valid_q <= 1'b1;
        rsp_error_q <= 1'b0;
        rsp_rdata_q <= latch_word(latch_rd_data_i, latch_word_q);
      end else begin
        rsp_valid_q <= local_valid && !latch_read;
        rsp_error_q <= reg_req_i.write ? write_error : read_error;
        rsp_rdata_q <= (reg_req_i.write || read_error) ? '0 : read_data;
      end
    end
  end

  always_comb begin
    if (rsp_valid_q) begin
      reg_rsp_o = '{ready: 1'b1, error: rsp_error_q, rdata: rsp_rdata_q};
    end else begin
      reg_rsp_o = snap_reg_rsp_i;
    end
  end

  assign req_o   = req_q;
  assign count_o = count_q;

  `HWK_ASSERT(one_answer_a, !(rsp_valid_q && snap_reg_rsp_i.ready), clk_i, rst_ni)
  `HWK_ASSERT(start_when_idle_a, start_o |-> !busy_i, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(rsp_known_a, reg_rsp_o.ready, clk_i, rst_ni)

endmodule
