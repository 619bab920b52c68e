`include "hwk_assert.svh"

module hwk_snap_regs
  import hwk_pkg::*;
  import hwk_snap_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  reg_req_t                     reg_req_i,
    output reg_rsp_t                     reg_rsp_o,
    input  sample_index_t                sample_index_i,
    input  logic          [NumBands-1:0] search_busy_i,
    input  snap_status_t  [NumBands-1:0] status_i,
    output logic          [NumBands-1:0] start_o,
    output sample_index_t                start_sample_o,
    output carr_rate_t    [NumBands-1:0] if_rate_o,
    output shift_t        [NumBands-1:0] shift_o,
    output logic                         release_o,
    output logic                         snap_next_valid_o,
    output sample_index_t                snap_next_o,
    input  logic                         snap_take_i
);

  typedef enum logic [1:0] {
    ReqIdle  = 2'd0,
    ReqCheck = 2'd1,
    ReqExec  = 2'd2
  } req_state_e;

  req_state_e                   req_state_q;
  logic                         req_write_q;
  logic          [RegAddrW-1:0] req_addr_q;
  logic          [        31:0] req_wdata_q;
  logic          [         3:0] req_wstrb_q;
  logic          [        31:0] start_lo_q;
  logic          [        31:0] start_hi_q;
  shift_t        [NumBands-1:0] shift_q;
  carr_rate_t    [NumBands-1:0] if_rate_q;
  logic                         capture_refused_q;
  logic                         release_refused_q;
  sample_index_t                candidate_q;
  logic                         begun_hi_gt_q;
  logic                         begun_hi_eq_q;
  logic                         begun_lo_ge_q;
  logic                         snap_next_valid_q;
  sample_index_t                snap_next_q;
  logic          [NumBands-1:0] start_q;
  logic                         release_q;
  reg_rsp_t                     rsp_q;
  sample_index_t                candidate;

  // start sample of the requested block, with the low word already written
  assign candidate = {reg_req_i.wdata[BlockHiW-1:0], start_lo_q, OffsetW'(0)};

  // decode of the request in service
  logic                is_write;
  logic                well_formed;
  logic [NumBands-1:0] mask;
  logic                any_held;
  logic                busy_hit;
  logic                begun;
  logic                capture_ok;
  logic                release_ok;
  logic [        31:0] status_word;

  assign is_write = req_write_q;
  assign well_formed = (req_addr_q[1:0] == 2'b00) && (!req_write_q || (req_wstrb_q == 4'hF));
  assign mask = req_wdata_q[MaskLsb+:NumBands];
  assign any_held = status_i[BandL1].valid || status_i[BandL1].capturing || status_i[BandL2].valid
                  || status_i[BandL2].capturing;
  assign busy_hit = |(search_busy_i & mask);
  assign begun = begun_hi_gt_q || (begun_hi_eq_q && begun_lo_ge_q);
  assign capture_ok = (mask != '0) && !any_held && !busy_hit && !begun;
  assign release_ok = (search_busy_i == '0);

  always_comb begin
    status_word = '0;
    for (int b = 0; b < NumBands; b++) begin
      status_word[4*b]   = status_i[b].valid;
      status_word[4*b+1] = status_i[b].capturing;
      status_word[4*b+2] = status_i[b].invalid;
    end
    status_word[8] = capture_refused_q;
    status_word[9] = release_refused_q;
  end

  // answer and command
  reg_rsp_t rsp_d;
  logic     exec;
  logic     do_capture;
  logic     do_release;

  assign exec = (req_state_q == ReqExec);
  assign do_capture = exec && is_write && well_formed && (req_addr_q == AddrStartHi) && capture_ok;
  assign do_release = exec && is_write && well_formed && (req_addr_q == AddrRelease) && release_ok;

  always_comb begin
    rsp_d = '0;
    if (exec) begin
      rsp_d.ready = 1'b1;
      if (!well_formed) begin
        rsp_d.error = 1'b1;
      end else begin
        case (req_addr_q)
          AddrStartLo: rsp_d.rdata = start_lo_q;
          AddrStartHi: begin
            rsp_d.rdata = start_hi_q;
            rsp_d.error = is_write && !capture_ok;
          end
          AddrShift: rsp_d.rdata = {20'd0, shift_q[BandL2], 4'd0, shift_q[BandL1]};
          AddrRelease: rsp_d.error = is_write && !release_ok;
          AddrL1IfRate: rsp_d.rdata = $unsigned(if_rate_q[BandL1]);
          AddrL2IfRate: rsp_d.rdata = $unsigned(if_rate_q[BandL2]);
          AddrStatus: rsp_d.rdata = status_word;
          AddrL1StartLo: begin
            rsp_d.rdata = status_i[BandL1].start[31:0];
            rsp_d.error = is_write;
          end
          AddrL1StartHi: begin
            rsp_d.rdata = status_i[BandL1].start[63:32];
            rsp_d.error = is_write;
          end
          AddrL2StartLo: begin
            rsp_d.rdata = status_i[BandL2].start[31:0];
            rsp_d.error = is_write;
          end
          AddrL2StartHi: begin
            rsp_d.rdata = status_i[BandL2].start[63:32];
            rsp_d.error = is_write;
          end
          default: rsp_d.error = 1'b1;
        endcase
      end
      if (is_write || rsp_d.error) begin
        rsp_d.rdata = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q <= ReqIdle;
      req_write_q <= 1'b0;
      req_addr_q <= '0;
      req_wdata_q <= '0;
      req_wstrb_q <= '0;
      candidate_q <= '0;
      begun_hi_gt_q <= 1'b0;
      begun_hi_eq_q <= 1'b0;
      begun_lo_ge_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
      case (req_state_q)
        ReqIdle: begin
          if (reg_req_i.valid) begin
            req_write_q <= reg_req_i.write;
            req_addr_q  <= reg_req_i.addr;
            req_wdata_q <= reg_req_i.wdata;
            req_wstrb_q <= reg_req_i.wstrb;
            candidate_q <= candidate;
            req_state_q <= ReqCheck;
          end
        end
        ReqCheck: begin
          begun_hi_gt_q <= sample_index_i[63:32] > candidate_q[63:32];
          begun_hi_eq_q <= sample_index_i[63:32] == candidate_q[63:32];
          begun_lo_ge_q <= sample_index_i[31:0] >= candidate_q[31:0];
          req_state_q   <= ReqExec;
        end
        default: req_state_q <= ReqIdle;
      endcase
    end
  end

  // registers
  logic write_ok;

  assign write_ok = exec && is_write && well_formed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_lo_q <= '0;
      start_hi_q <= '0;
      shift_q <= '0;
      if_rate_q <= '0;
      capture_refused_q <= 1'b0;
      release_refused_q <= 1'b0;
      snap_next_valid_q <= 1'b0;
      snap_next_q <= '0;
      start_q <= '0;
      release_q <= 1'b0;
    end else begin
      start_q   <= do_capture ? mask : '0;
      release_q <= do_release;

      if (write_ok) begin
        case (req_addr_q)
          AddrStartLo: start_lo_q <= req_wdata_q;
          AddrShift: begin
            shift_q[BandL1] <= req_wdata_q[3:0];
            shift_q[BandL2] <= req_wdata_q[11:8];
          end
          AddrL1IfRate: if_rate_q[BandL1] <= carr_rate_t'(req_wdata_q);
          AddrL2IfRate: if_rate_q[BandL2] <= carr_rate_t'(req_wdata_q);
          default: ;
        endcase
      end

      if (do_capture) begin
        start_hi_q <= {6'd0, mask, req_wdata_q[BlockHiW-1:0]};
      end

      // refusal flags, a new refusal wins over a clear
      if (write_ok && (req_addr_q == AddrStatus)) begin
        if (req_wdata_q[8]) capture_refused_q <= 1'b0;
        if (req_wdata_q[9]) release_refused_q <= 1'b0;
      end
      if (exec && is_write && (req_addr_q == AddrStartHi) && !do_capture) begin
        capture_refused_q <= 1'b1;
      end
      if (exec && is_write && (req_addr_q == AddrRelease) && !do_release) begin
        release_refused_q <= 1'b1;
      end

      // start offered to the scheduler
      if (do_capture) begin
        snap_next_valid_q <= 1'b1;
        snap_next_q <= candidate_q;
      end else if (do_release || snap_take_i) begin
        snap_next_valid_q <= 1'b0;
      end
    end
  end

  assign reg_rsp_o = rsp_q;
  assign start_o = start_q;
  assign start_sample_o = snap_next_q;
  assign if_rate_o = if_rate_q;
  assign shift_o = shift_q;
  assign release_o = release_q;
  assign snap_next_valid_o = snap_next_valid_q;
  assign snap_next_o = snap_next_q;

  `HWK_ASSERT(one_request_at_a_time_a, reg_req_i.valid |-> (req_state_q == ReqIdle), clk_i, rst_ni)
  `HWK_ASSERT(take_needs_start_a, snap_take_i |-> snap_next_valid_q, clk_i, rst_ni)
  `HWK_ASSERT(response_pulse_a, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)
  `HWK_ASSERT(capture_when_free_a, do_capture |-> !any_held && (search_busy_i & mask) == '0, clk_i,
              rst_ni)
  `HWK_ASSERT_KNOWN(rsp_known_a, reg_rsp_o.ready, clk_i, rst_ni)

endmodule
