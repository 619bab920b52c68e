`include "hwk_assert.svh"

module hwk_meas_epoch
  import hwk_pkg::*;
  import hwk_meas_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         req_valid_i,
    input  logic                         req_write_i,
    input  logic          [RegAddrW-1:0] req_addr_i,
    input  logic          [        31:0] req_wdata_i,
    output logic                         rsp_valid_o,
    output logic                         rsp_error_o,
    output logic          [        31:0] rsp_rdata_o,
    input  block_t                       round_i,
    input  logic                         epoch_take_i,
    output logic                         epoch_next_valid_o,
    output sample_index_t                epoch_next_o,
    output logic                         take_o
);

  localparam int unsigned HalfW = BlockW / 2;

  typedef enum logic [1:0] {
    ReqIdle,
    ReqExec,
    ReqCompare,
    ReqDecide
  } req_state_e;

  typedef enum logic [1:0] {
    ActNone,
    ActEnable,
    ActRebase
  } action_e;

  // block ordering split in two halves
  function automatic logic [2:0] compare_halves(block_t a, block_t b);
    logic gt_hi;
    logic eq_hi;
    logic gt_lo;
    gt_hi = a[BlockW-1:HalfW] > b[BlockW-1:HalfW];
    eq_hi = a[BlockW-1:HalfW] == b[BlockW-1:HalfW];
    gt_lo = a[HalfW-1:0] > b[HalfW-1:0];
    return {gt_hi, eq_hi, gt_lo};
  endfunction

  function automatic logic halves_greater(logic [2:0] halves);
    return halves[2] || (halves[1] && halves[0]);
  endfunction

  // registers
  logic          [EpochPeriodW-1:0] period_q;
  logic          [            31:0] start_lo_q;
  logic          [            31:0] start_hi_q;
  logic                             enable_q;

  // request sequencing
  req_state_e                       req_state_q;
  logic                             req_write_q;
  logic          [    RegAddrW-1:0] req_addr_q;
  logic          [            31:0] req_wdata_q;
  sample_index_t                    candidate_q;
  block_t                           round_seen_q;
  logic          [             2:0] candidate_halves_q;
  logic                             rsp_valid_q;
  logic                             rsp_error_q;
  logic          [            31:0] rsp_rdata_q;

  // The round is registered at the port, because its 64-bit compares do not
  // fit the input budget. Decisions then see the round one cycle late, which
  // the scheduler's settle cycles cover.
  block_t                           round_q;

  // The take is registered at the port too, because it selects the update of
  // the whole schedule. The advance comes one cycle later, and the rounds
  // between two takes are far longer than that.
  logic                             take_q;

  // schedule
  sample_index_t                    next_q;
  logic                             next_valid_q;
  logic                             advance_high_q;
  logic                             carry_q;
  logic          [             2:0] stale_halves_q;
  logic                             stale_armed_q;

  logic                             decide;
  logic                             accept;
  logic                             advance;
  logic                             stale;
  logic                             disable_now;
  logic                             rebase_now;
  logic                             next_update;
  logic          [            32:0] low_sum;

  // write decode
  action_e                          exec_action;
  logic                             exec_error;
  logic          [            31:0] exec_rdata;

  always_comb begin
    exec_action = ActNone;
    exec_error  = 1'b0;
    exec_rdata  = '0;
    case (req_addr_q)
      EpochPeriodAddr: begin
        exec_rdata = 32'(period_q);
        if (req_write_q) begin
          exec_error = (req_wdata_q < 32'(PeriodMin)) || (req_wdata_q > 32'(PeriodMax));
        end
      end
      EpochStartLoAddr: exec_rdata = start_lo_q;
      EpochStartHiAddr: begin
        exec_rdata = start_hi_q;
        if (req_write_q && enable_q) begin
          exec_action = ActRebase;
        end
      end
      EpochCtrlAddr: begin
        exec_rdata = {31'b0, enable_q};
        if (req_write_q && req_wdata_q[0] && !enable_q) begin
          exec_action = ActEnable;
        end
      end
      default: exec_error = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '0;
      take_q  <= 1'b0;
    end else begin
      round_q <= round_i;
      take_q  <= epoch_take_i;
    end
  end

  assign decide = (req_state_q == ReqDecide) && (round_q == round_seen_q);
  assign accept = decide && halves_greater(candidate_halves_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q <= ReqIdle;
      req_write_q <= 1'b0;
      req_addr_q <= '0;
      req_wdata_q <= '0;
      candidate_q <= '0;
      round_seen_q <= '0;
      candidate_halves_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
      period_q <= PeriodMin;
      start_lo_q <= '0;
      start_hi_q <= '0;
      enable_q <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      case (req_state_q)
        ReqIdle: begin
          if (req_valid_i) begin
            req_write_q <= req_write_i;
            req_addr_q  <= req_addr_i;
            req_wdata_q <= req_wdata_i;
            req_state_q <= ReqExec;
          end
        end

        ReqExec: begin
          candidate_q <= (exec_action == ActRebase) ? {req_wdata_q, start_lo_q}
                                                    : {start_hi_q, start_lo_q};
          if (exec_action == ActNone) begin
            rsp_valid_q <= 1'b1;
            rsp_error_q <= exec_error;
            rsp_rdata_q <= req_write_q ? '0 : exec_rdata;
            req_state_q <= ReqIdle;
            if (req_write_q && !exec_error) begin
              case (req_addr_q)
                EpochPeriodAddr: period_q <= EpochPeriodW'(req_wdata_q);
                EpochStartLoAddr: start_lo_q <= req_wdata_q;
                EpochStartHiAddr: start_hi_q <= req_wdata_q;
                EpochCtrlAddr: enable_q <= req_wdata_q[0] && enable_q;
                default: ;
              endcase
            end
          end else begin
            req_state_q <= ReqCompare;
          end
        end

        // the round may move on between the compare and the decision, so the
        // compare is repeated until it saw the round in force when applied
        ReqCompare: begin
          round_seen_q <= round_q;
          candidate_halves_q <= compare_halves(block_of(candidate_q), round_q);
          req_state_q <= ReqDecide;
        end

        ReqDecide: begin
          if (!decide) begin
            round_seen_q <= round_q;
            candidate_halves_q <= compare_halves(block_of(candidate_q), round_q);
          end else begin
            rsp_valid_q <= 1'b1;
            rsp_error_q <= !accept;
            rsp_rdata_q <= '0;
            req_state_q <= ReqIdle;
            if (accept) begin
              start_hi_q <= candidate_q[63:32];
              enable_q   <= 1'b1;
            end
          end
        end

        default: req_state_q <= ReqIdle;
      endcase
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_error_o = rsp_error_q;
  assign rsp_rdata_o = rsp_rdata_q;

  // schedule advance
  assign disable_now = (req_state_q == ReqExec) && req_write_q && (req_addr_q == EpochCtrlAddr)
                     && !req_wdata_q[0];
  assign rebase_now = accept;
  assign stale = stale_armed_q && next_valid_q && halves_greater(stale_halves_q);
  assign advance = next_valid_q && (take_q || stale) && !rebase_now && !disable_now;
  assign low_sum = {1'b0, next_q[31:0]} + 33'(period_q);
  assign next_update = advance || advance_high_q || rebase_now || disable_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      next_valid_q <= 1'b0;
      advance_high_q <= 1'b0;
      carry_q <= 1'b0;
      stale_halves_q <= '0;
      stale_armed_q <= 1'b0;
    end else begin
      stale_halves_q <= compare_halves(round_q, block_of(next_q));
      stale_armed_q  <= next_valid_q && !next_update;

      if (rebase_now) begin
        next_q <= candidate_q;
        next_valid_q <= 1'b1;
        advance_high_q <= 1'b0;
      end else if (disable_now) begin
        next_valid_q   <= 1'b0;
        advance_high_q <= 1'b0;
      end else if (advance) begin
        next_q[31:0] <= low_sum[31:0];
        carry_q <= low_sum[32];
        next_valid_q <= 1'b0;
        advance_high_q <= 1'b1;
      end else if (advance_high_q) begin
        next_q[63:32]  <= next_q[63:32] + 32'(carry_q);
        next_valid_q   <= enable_q;
        advance_high_q <= 1'b0;
      end
    end
  end

  assign epoch_next_valid_o = next_valid_q;
  assign epoch_next_o = next_q;
  assign take_o = take_q;

  `HWK_ASSERT(take_needs_epoch_a, epoch_take_i |-> next_valid_q, clk_i, rst_ni)
  `HWK_ASSERT(no_request_while_busy_a, req_valid_i |-> (req_state_q == ReqIdle), clk_i, rst_ni)
  `HWK_ASSERT(period_in_range_a, (period_q >= PeriodMin) && (period_q <= PeriodMax), clk_i, rst_ni)
  `HWK_ASSERT(valid_implies_enable_a, next_valid_q |-> enable_q, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(next_valid_known_a, next_valid_q, clk_i, rst_ni)

endmodule
