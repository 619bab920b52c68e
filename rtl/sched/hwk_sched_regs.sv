`include "hwk_assert.svh"

module hwk_sched_regs
  import hwk_pkg::*;
  import hwk_sched_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  reg_req_t                        reg_req_i,
    output reg_rsp_t                        reg_rsp_o,
    output stage_cfg_t                      stg_cfg_o,
    output block_t                          stg_start_o,
    output logic                            commit_valid_o,
    output logic          [   ChannelW-1:0] commit_chan_o,
    input  logic                            commit_done_i,
    input  logic                            commit_refused_i,
    input  chan_mode_e    [NumChannels-1:0] chan_mode_i,
    input  generation_t   [NumChannels-1:0] chan_gen_i,
    input  channel_mask_t                   halted_i,
    input  channel_mask_t                   pending_i,
    input  channel_mask_t                   overrun_set_i,
    output channel_mask_t                   overrun_o,
    output lfsr_state_t                     lfsr_poly_o,
    output lfsr_state_t   [      LfsrW-1:0] jump_rows_o,
    output carr_rate_t                      l1_if_rate_o
);

  localparam logic [RegAddrW-1:0] AddrMode = 16'h0100;
  localparam logic [RegAddrW-1:0] AddrSpacing = 16'h0104;
  localparam logic [RegAddrW-1:0] AddrStartLo = 16'h0108;
  localparam logic [RegAddrW-1:0] AddrStartHi = 16'h010C;
  localparam logic [RegAddrW-1:0] AddrCarrRate = 16'h0110;
  localparam logic [RegAddrW-1:0] AddrCarrFrac = 16'h0114;
  localparam logic [RegAddrW-1:0] AddrCarrInt = 16'h0118;
  localparam logic [RegAddrW-1:0] AddrCodeRate = 16'h011C;
  localparam logic [RegAddrW-1:0] AddrCodeFrac = 16'h0120;
  localparam logic [RegAddrW-1:0] AddrCodeChip = 16'h0124;
  localparam logic [RegAddrW-1:0] AddrCodeA = 16'h0128;
  localparam logic [RegAddrW-1:0] AddrCodeB = 16'h012C;
  localparam logic [RegAddrW-1:0] AddrCmReset = 16'h0130;
  localparam logic [RegAddrW-1:0] AddrClReset = 16'h0134;
  localparam logic [RegAddrW-1:0] AddrCommit = 16'h0140;
  localparam logic [RegAddrW-1:0] AddrLfsrPoly = 16'h0150;
  localparam logic [RegAddrW-1:0] AddrL1IfRate = 16'h0154;
  localparam logic [RegAddrW-1:0] AddrOverrunLo = 16'h0160;
  localparam logic [RegAddrW-1:0] AddrOverrunHi = 16'h0164;
  localparam logic [RegAddrW-1:0] AddrJumpRow = 16'h0180;
  localparam logic [RegAddrW-1:0] AddrChanStatus = 16'h0200;

  localparam lfsr_state_t GpsPoly = 27'o445112474;
  localparam int unsigned StartHiW = BlockW - 32;
  localparam int unsigned MaxSpacing = 2048;
  localparam int unsigned MaxChip = L2CompositeLength;
  localparam logic [31:0] MinCodeRate = 32'h0800_0000;
  localparam logic [31:0] MaxCodeRate = 32'h2000_0000;

  stage_cfg_t                   cfg_q;
  block_t                       start_q;
  logic          [        31:0] start_lo_q;
  lfsr_state_t                  poly_q;
  lfsr_state_t   [   LfsrW-1:0] jump_q;
  carr_rate_t                   if_rate_q;
  channel_mask_t                overrun_q;
  logic                         commit_busy_q;
  logic          [ChannelW-1:0] commit_chan_q;
  reg_rsp_t                     rsp_q;

  // decode
  logic          [RegAddrW-1:0] addr;
  logic          [        31:0] wdata;
  logic                         aligned;
  logic                         is_write;
  logic                         is_read;
  logic                         in_jump;
  logic                         in_status;
  logic          [         4:0] jump_index;
  logic          [         5:0] status_index;

  // The request is registered before the decode, because the range checks
  // behind it do not fit the input budget. The bus allows the extra cycle.
  reg_req_t                     req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= reg_req_i;
    end
  end

  assign addr = req_q.addr;
  assign wdata = req_q.wdata;
  assign aligned = (addr[1:0] == 2'b00) && (!req_q.write || req_q.wstrb == 4'hF);
  assign is_write = req_q.valid && req_q.write && !commit_busy_q;
  assign is_read = req_q.valid && !req_q.write && !commit_busy_q;
  assign in_jump = (addr >= AddrJumpRow) && (addr < AddrJumpRow + RegAddrW'(4 * LfsrW));
  assign in_status = (addr >= AddrChanStatus) &&
      (addr < AddrChanStatus + RegAddrW'(4 * NumChannels));
  assign jump_index = 5'((addr - AddrJumpRow) >> 2);
  assign status_index = 6'((addr - AddrChanStatus) >> 2);

  // field checks
  logic mode_ok;
  logic spacing_ok;
  logic chip_ok;
  logic start_hi_ok;
  logic code_rate_ok;

  assign mode_ok = (wdata[2:0] <= 3'(ModeCl)) && (wdata[13:8] != 6'd0) &&
      (32'(wdata[13:8]) <= MaxPrn);
  assign spacing_ok = (32'(wdata[11:0]) <= MaxSpacing) && (32'(wdata[27:16]) <= MaxSpacing);
  assign chip_ok = (32'(wdata[14:0]) < MaxChip) && (32'(wdata[22:16]) < CmPeriodsPerCl);
  assign start_hi_ok = (wdata[31:StartHiW] == '0);
  assign code_rate_ok = (wdata >= MinCodeRate) && (wdata <= MaxCodeRate);

  // read mux
  logic [31:0] rdata;
  logic        decoded;
  logic        write_ok;

  always_comb begin
    rdata = '0;
    decoded = 1'b1;
    write_ok = 1'b1;
    case (addr)
      AddrMode: begin
        rdata[2:0] = cfg_q.mode;
        rdata[13:8] = cfg_q.prn;
        rdata[20:16] = cfg_q.int_len;
        rdata[25:24] = cfg_q.coef_set;
        rdata[28] = cfg_q.aid_en;
        rdata[29] = cfg_q.hold;
        write_ok = mode_ok;
      end
      AddrSpacing: begin
        rdata[11:0] = cfg_q.early_spacing;
        rdata[27:16] = cfg_q.very_early_spacing;
        write_ok = spacing_ok;
      end
      AddrStartLo: rdata = start_q[31:0];
      AddrStartHi: begin
        rdata[StartHiW-1:0] = start_q[BlockW-1:32];
        write_ok = start_hi_ok;
      end
      AddrCarrRate: rdata = $unsigned(cfg_q.carr_rate);
      AddrCarrFrac: rdata = cfg_q.carr_frac;
      AddrCarrInt: rdata = cfg_q.carr_int;
      AddrCodeRate: begin
        rdata = cfg_q.code_rate;
        write_ok = code_rate_ok;
      end
      AddrCodeFrac: rdata = cfg_q.code_frac;
      AddrCodeChip: begin
        rdata[ChipW-1:0] = cfg_q.code_chip;
        rdata[16+:PeriodW] = cfg_q.code_period;
        write_ok = chip_ok;
      end
      AddrCodeA: rdata[LfsrW-1:0] = cfg_q.code_a;
      AddrCodeB: rdata[LfsrW-1:0] = cfg_q.code_b;
      AddrCmReset: rdata[LfsrW-1:0] = cfg_q.cm_reset;
      AddrClReset: rdata[LfsrW-1:0] = cfg_q.cl_reset;
      AddrCommit: rdata = '0;
      AddrLfsrPoly: rdata[LfsrW-1:0] = poly_q;
      AddrL1IfRate: rdata = $unsigned(if_rate_q);
      AddrOverrunLo: rdata = overrun_q[31:0];
      AddrOverrunHi: rdata[NumChannels-33:0] = overrun_q[NumChannels-1:32];
      default: begin
        if (in_jump) begin
          rdata[LfsrW-1:0] = jump_q[jump_index];
        end else if (in_status) begin
          rdata[2:0] = chan_mode_i[status_index];
          rdata[3] = halted_i[status_index];
          rdata[4] = pending_i[status_index];
          rdata[15:8] = chan_gen_i[status_index];
        end else begin
          decoded = 1'b0;
        end
      end
    endcase
  end

  logic accept_write;
  logic start_commit;

  assign accept_write = is_write && aligned && decoded && write_ok && !in_status;
  assign start_commit = accept_write && (addr == AddrCommit);

  // staging and settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      start_q <= '0;
      start_lo_q <= '0;
      poly_q <= GpsPoly;
      jump_q <= '0;
      if_rate_q <= '0;
    end else if (accept_write) begin
      case (addr)
        AddrMode: begin
          cfg_q.mode <= chan_mode_e'(wdata[2:0]);
          cfg_q.prn <= wdata[13:8];
          cfg_q.int_len <= wdata[20:16];
          cfg_q.coef_set <= wdata[25:24];
          cfg_q.aid_en <= wdata[28];
          cfg_q.hold <= wdata[29];
        end
        AddrSpacing: begin
          cfg_q.early_spacing <= wdata[11:0];
          cfg_q.very_early_spacing <= wdata[27:16];
        end
        AddrStartLo: start_lo_q <= wdata;
        AddrStartHi: start_q <= {wdata[StartHiW-1:0], start_lo_q};
        AddrCarrRate: cfg_q.carr_rate <= $signed(wdata);
        AddrCarrFrac: cfg_q.carr_frac <= wdata;
        AddrCarrInt: cfg_q.carr_int <= wdata;
        AddrCodeRate: cfg_q.code_rate <= wdata;
        AddrCodeFrac: cfg_q.code_frac <= wdata;
        AddrCodeChip: begin
          cfg_q.code_chip   <= wdata[ChipW-1:0];
          cfg_q.code_period <= wdata[16+:PeriodW];
        end
        AddrCodeA: cfg_q.code_a <= wdata[LfsrW-1:0];
        AddrCodeB: cfg_q.code_b <= wdata[LfsrW-1:0];
        AddrCmReset: cfg_q.cm_reset <= wdata[LfsrW-1:0];
        AddrClReset: cfg_q.cl_reset <= wdata[LfsrW-1:0];
        AddrLfsrPoly: poly_q <= wdata[LfsrW-1:0];
        AddrL1IfRate: if_rate_q <= $signed(wdata);
        default: begin
          if (in_jump) begin
            jump_q[jump_index] <= wdata[LfsrW-1:0];
          end
        end
      endcase
    end
  end

  // overrun flags
  channel_mask_t overrun_clear;

  always_comb begin
    overrun_clear = '0;
    if (accept_write && addr == AddrOverrunLo) begin
      overrun_clear[31:0] = wdata;
    end
    if (accept_write && addr == AddrOverrunHi) begin
      overrun_clear[NumChannels-1:32] = wdata[NumChannels-33:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= '0;
    end else begin
      overrun_q <= (overrun_q & ~overrun_clear) | overrun_set_i;
    end
  end

  // commit handshake and response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_busy_q <= 1'b0;
      commit_chan_q <= '0;
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (start_commit) begin
        commit_busy_q <= 1'b1;
        commit_chan_q <= wdata[ChannelW-1:0];
      end else if (commit_busy_q && commit_done_i) begin
        commit_busy_q <= 1'b0;
        rsp_q.ready   <= 1'b1;
        rsp_q.error   <= commit_refused_i;
      end else if (is_write) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= !accept_write && !(aligned && in_status);
      end else if (is_read) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= !aligned || !decoded;
        rsp_q.rdata <= (aligned && decoded) ? rdata : '0;
      end
    end
  end

  assign reg_rsp_o = rsp_q;
  assign stg_cfg_o = cfg_q;
  assign stg_start_o = start_q;
  assign commit_valid_o = commit_busy_q;
  assign commit_chan_o = commit_chan_q;
  assign overrun_o = overrun_q;
  assign lfsr_poly_o = poly_q;
  assign jump_rows_o = jump_q;
  assign l1_if_rate_o = if_rate_q;

  `HWK_ASSERT(no_request_while_busy_a, commit_busy_q |-> !req_q.valid, clk_i, rst_ni)
  `HWK_ASSERT(done_only_when_busy_a, commit_done_i |-> commit_busy_q, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(rsp_known_a, {rsp_q.ready, rsp_q.error}, clk_i, rst_ni)

endmodule
