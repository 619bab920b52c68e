`include "hwk_assert.svh"

module hwk_lock_regs
  import hwk_pkg::*;
  import hwk_lock_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  reg_req_t       reg_req_i,
    output reg_rsp_t       reg_rsp_o,
    output lock_cfg_t      cfg_o,
    output ho_cfg_t        ho_cfg_o,
    input  ho_status_vec_t ho_status_i
);

  localparam logic [RegAddrW-1:0] AddrIqShift = 16'h0A00;
  localparam logic [RegAddrW-1:0] AddrPli = 16'h0A04;
  localparam logic [RegAddrW-1:0] AddrPllCount = 16'h0A08;
  localparam logic [RegAddrW-1:0] AddrCn0Win = 16'h0A0C;
  localparam logic [RegAddrW-1:0] AddrCodeThr = 16'h0A10;
  localparam logic [RegAddrW-1:0] AddrSlipThr = 16'h0A14;
  localparam logic [RegAddrW-1:0] AddrBsMin = 16'h0A18;
  localparam logic [RegAddrW-1:0] AddrBsCtrl = 16'h0A1C;
  localparam logic [RegAddrW-1:0] AddrHoCtrl = 16'h0A20;
  localparam logic [RegAddrW-1:0] AddrHoThr = 16'h0A24;
  localparam logic [RegAddrW-1:0] AddrCodeCount = 16'h0A28;
  localparam logic [RegAddrW-1:0] AddrIqExtra = 16'h0A2C;
  localparam logic [RegAddrW-1:0] AddrHoStatus = 16'h0A80;

  localparam lock_cfg_t CfgReset = '{
      iq_shift: 5'd8,
      iq_extra_l2: 4'd0,
      iq_extra_sync: 4'd0,
      pli_frac: 8'd205,
      pli_shift: 4'd3,
      pll_on: 8'd50,
      pll_off: 8'd10,
      cn0_win: 4'd8,
      code_on: 16'd7680,
      code_off: 16'd6912,
      code_count: 4'd1,
      slip_thr: 16'h2000,
      bs_min: 16'd40,
      bs_margin: 8'd8,
      bs_int_len: 5'd20
  };

  localparam ho_cfg_t HoCfgReset = '{
      enable: 1'b0,
      verify_periods: 4'd4,
      cm_shift: 4'd1,
      runner_shift: 4'd2
  };

  lock_cfg_t cfg_d;
  lock_cfg_t cfg_q;
  ho_cfg_t ho_cfg_d;
  ho_cfg_t ho_cfg_q;
  logic in_status;
  l2_index_t status_index;

  assign in_status = (reg_req_i.addr >= AddrHoStatus)
      && (reg_req_i.addr < AddrHoStatus + RegAddrW'(4 * NumL2Channels))
      && (reg_req_i.addr[1:0] == 2'b00);
  assign status_index = l2_index_t'((reg_req_i.addr - AddrHoStatus) >> 2);
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;
  logic [31:0] rdata;
  logic known;
  logic legal;
  logic [31:0] wdata;

  assign wdata = reg_req_i.wdata;

  // read view and write legality
  always_comb begin
    rdata = '0;
    known = 1'b1;
    legal = 1'b1;
    case (reg_req_i.addr)
      AddrIqShift: begin
        rdata[4:0] = cfg_q.iq_shift;
        legal = (wdata[4:0] <= 5'd16);
      end
      AddrPli: begin
        rdata[11:0] = {cfg_q.pli_shift, cfg_q.pli_frac};
      end
      AddrPllCount: begin
        rdata[15:0] = {cfg_q.pll_off, cfg_q.pll_on};
        legal = (wdata[7:0] != '0) && (wdata[15:8] != '0);
      end
      AddrCn0Win: begin
        rdata[3:0] = cfg_q.cn0_win;
        legal = (wdata[3:0] != '0) && (wdata[3:0] <= 4'(MaxWin));
      end
      AddrCodeThr: begin
        rdata = {cfg_q.code_off, cfg_q.code_on};
        legal = (wdata[31:16] <= wdata[15:0]);
      end
      AddrSlipThr: begin
        rdata[15:0] = cfg_q.slip_thr;
      end
      AddrCodeCount: begin
        rdata[LowCountW-1:0] = cfg_q.code_count;
        legal = (wdata[LowCountW-1:0] != '0);
      end
      AddrBsMin: begin
        rdata[15:0] = cfg_q.bs_min;
      end
      AddrIqExtra: begin
        rdata[11:0] = {cfg_q.iq_extra_sync, 4'b0, cfg_q.iq_extra_l2};
      end
      AddrBsCtrl: begin
        rdata[12:0] = {cfg_q.bs_int_len, cfg_q.bs_margin};
        legal = (wdata[7:0] != '0) && (wdata[12:8] inside {5'd1, 5'd2, 5'd4, 5'd5, 5'd10, 5'd20});
      end
      AddrHoCtrl: begin
        rdata[11:0] = {ho_cfg_q.verify_periods, 7'b0, ho_cfg_q.enable};
        legal = (wdata[11:8] != '0);
      end
      AddrHoThr: begin
        rdata[11:0] = {ho_cfg_q.runner_shift, 4'b0, ho_cfg_q.cm_shift};
      end
      default: begin
        known = 1'b0;
      end
    endcase
    if (in_status) begin
      known = 1'b1;
      legal = 1'b0;
      rdata[14:0] = {
        ho_status_i[status_index].hyp,
        4'b0,
        ho_status_i[status_index].pass,
        ho_status_i[status_index].phase
      };
    end
  end

  // register writes
  always_comb begin
    cfg_d = cfg_q;
    if (reg_req_i.valid && reg_req_i.write && known && legal && reg_req_i.wstrb == 4'hF) begin
      case (reg_req_i.addr)
        AddrIqShift: cfg_d.iq_shift = wdata[4:0];
        AddrPli: begin
          cfg_d.pli_frac  = wdata[7:0];
          cfg_d.pli_shift = wdata[11:8];
        end
        AddrPllCount: begin
          cfg_d.pll_on  = wdata[7:0];
          cfg_d.pll_off = wdata[15:8];
        end
        AddrCn0Win: cfg_d.cn0_win = wdata[3:0];
        AddrCodeThr: begin
          cfg_d.code_on  = wdata[15:0];
          cfg_d.code_off = wdata[31:16];
        end
        AddrSlipThr: cfg_d.slip_thr = wdata[15:0];
        AddrCodeCount: cfg_d.code_count = wdata[LowCountW-1:0];
        AddrBsMin: cfg_d.bs_min = wdata[15:0];
        AddrIqExtra: begin
          cfg_d.iq_extra_l2   = wdata[3:0];
          cfg_d.iq_extra_sync = wdata[11:8];
        end
        AddrBsCtrl: begin
          cfg_d.bs_margin  = wdata[7:0];
          cfg_d.bs_int_len = wdata[12:8];
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    ho_cfg_d = ho_cfg_q;
    if (reg_req_i.valid && reg_req_i.write && known && legal && reg_req_i.wstrb == 4'hF) begin
      case (reg_req_i.addr)
        AddrHoCtrl: begin
          ho_cfg_d.enable = wdata[0];
          ho_cfg_d.verify_periods = wdata[11:8];
        end
        AddrHoThr: begin
          ho_cfg_d.cm_shift = wdata[3:0];
          ho_cfg_d.runner_shift = wdata[11:8];
        end
        default: ;
      endcase
    end
  end

  // one-cycle response
  always_comb begin
    rsp_d       = '0;
    rsp_d.ready = reg_req_i.valid;
    if (reg_req_i.valid) begin
      if (reg_req_i.write) begin
        rsp_d.error = !known || !legal || reg_req_i.wstrb != 4'hF;
      end else begin
        rsp_d.error = !known;
        rsp_d.rdata = known ? rdata : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
      ho_cfg_q <= HoCfgReset;
      rsp_q <= '0;
    end else begin
      cfg_q <= cfg_d;
      ho_cfg_q <= ho_cfg_d;
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_o = rsp_q;
  assign cfg_o     = cfg_q;
  assign ho_cfg_o  = ho_cfg_q;

  `HWK_ASSERT(answer_next_cycle_a, reg_req_i.valid |=> reg_rsp_o.ready, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(request_known_a, reg_req_i.valid, clk_i, rst_ni)

endmodule
