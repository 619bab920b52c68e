`include "hwk_assert.svh"

module hwk_sched_start
  import hwk_pkg::*;
  import hwk_sched_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  block_t                       round_i,
    input  block_t                       next_round_i,
    input  logic                         started_i,
    input  logic                         round_advance_i,
    input  logic                         commit_valid_i,
    input  logic          [ChannelW-1:0] commit_chan_i,
    input  chan_mode_e                   stg_mode_i,
    input  int_len_t                     stg_int_len_i,
    input  block_t                       stg_start_i,
    input  logic                         inst_clear_i,
    input  channel_t                     inst_chan_i,
    output logic                         scan_read_o,
    output channel_t                     scan_addr_o,
    input  block_t                       scan_start_i,
    output logic                         scan_busy_o,
    output logic                         commit_idle_o,
    output logic                         commit_done_o,
    output logic                         commit_accept_o,
    output channel_t                     commit_index_o,
    output channel_mask_t                pending_o,
    output channel_mask_t                due_o
);

  typedef enum logic [1:0] {
    CommitIdle,
    CommitCompare,
    CommitDecide
  } commit_state_e;

  channel_mask_t pending_q;
  channel_mask_t due_q;

  // install due scan, one channel per cycle
  // the start blocks live in the config store, whose port is free while the scan runs
  logic          scan_busy_q;
  channel_t      scan_index_q;
  logic          scan_read;
  logic          scan_read_q;
  channel_t      scan_read_index_q;
  logic          scan_read_pending_q;
  logic          scan_check_q;
  channel_t      scan_check_index_q;
  logic          scan_pending_q;
  logic          scan_lo_eq_q;
  logic          scan_hi_eq_q;

  assign scan_read = scan_busy_q && 32'(scan_index_q) < NumChannels;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_busy_q <= 1'b0;
      scan_index_q <= '0;
      scan_read_q <= 1'b0;
      scan_read_index_q <= '0;
      scan_read_pending_q <= 1'b0;
      scan_check_q <= 1'b0;
      scan_check_index_q <= '0;
      scan_pending_q <= 1'b0;
      scan_lo_eq_q <= 1'b0;
      scan_hi_eq_q <= 1'b0;
    end else begin
      scan_read_q  <= 1'b0;
      scan_check_q <= 1'b0;
      if (round_advance_i) begin
        scan_busy_q  <= 1'b1;
        scan_index_q <= '0;
      end else if (scan_busy_q && !scan_read_q && !scan_check_q &&
                   scan_index_q == channel_t'(NumChannels)) begin
        scan_busy_q <= 1'b0;
      end else if (scan_read) begin
        scan_read_q <= 1'b1;
        scan_read_index_q <= scan_index_q;
        scan_read_pending_q <= pending_q[scan_index_q];
        scan_index_q <= scan_index_q + 1'b1;
      end

      if (scan_read_q) begin
        scan_check_q <= 1'b1;
        scan_check_index_q <= scan_read_index_q;
        scan_pending_q <= scan_read_pending_q;
        scan_lo_eq_q <= scan_start_i[31:0] == next_round_i[31:0];
        scan_hi_eq_q <= scan_start_i[BlockW-1:32] == next_round_i[BlockW-1:32];
      end
    end
  end

  // commit decision
  commit_state_e commit_state_q;
  logic          late_hi_lt_q;
  logic          late_hi_eq_q;
  logic          late_lo_le_q;
  logic          due_lo_eq_q;
  logic          due_hi_eq_q;
  logic          static_refuse_q;
  logic          commit_accept;
  logic          static_refuse;
  channel_t      commit_index;

  assign commit_index = channel_t'(commit_chan_i);

  always_comb begin
    logic l1;
    logic int_ok;
    l1 = is_l1(commit_index);
    case (stg_int_len_i)
      5'd1, 5'd2, 5'd4, 5'd5, 5'd10, 5'd20: int_ok = 1'b1;
      default: int_ok = 1'b0;
    endcase
    static_refuse = 1'b0;
    if (32'(commit_chan_i) >= NumChannels) begin
      static_refuse = 1'b1;
    end
    case (stg_mode_i)
      ModeOff: ;
      ModeCa:  static_refuse |= !l1 || !int_ok;
      ModeCm, ModeClSearch, ModeClVerify, ModeCl: begin
        static_refuse |= l1 || (stg_int_len_i != 5'd1);
      end
      default: static_refuse = 1'b1;
    endcase
  end

  assign commit_accept = (commit_state_q == CommitDecide) && !static_refuse_q &&
      !pending_q[commit_index] && !(started_i && (late_hi_lt_q || (late_hi_eq_q && late_lo_le_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_state_q <= CommitIdle;
      late_hi_lt_q <= 1'b0;
      late_hi_eq_q <= 1'b0;
      late_lo_le_q <= 1'b0;
      due_lo_eq_q <= 1'b0;
      due_hi_eq_q <= 1'b0;
      static_refuse_q <= 1'b0;
    end else begin
      case (commit_state_q)
        CommitIdle: begin
          if (commit_valid_i) begin
            commit_state_q <= CommitCompare;
          end
        end
        CommitCompare: begin
          late_hi_lt_q <= stg_start_i[BlockW-1:32] < round_i[BlockW-1:32];
          late_hi_eq_q <= stg_start_i[BlockW-1:32] == round_i[BlockW-1:32];
          late_lo_le_q <= stg_start_i[31:0] <= round_i[31:0];
          due_lo_eq_q <= stg_start_i[31:0] == next_round_i[31:0];
          due_hi_eq_q <= stg_start_i[BlockW-1:32] == next_round_i[BlockW-1:32];
          static_refuse_q <= static_refuse;
          if (!scan_busy_q) begin
            commit_state_q <= CommitDecide;
          end
        end
        CommitDecide: commit_state_q <= CommitIdle;
        default: commit_state_q <= CommitIdle;
      endcase
    end
  end

  // start bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      due_q     <= '0;
    end else begin
      if (scan_check_q) begin
        due_q[scan_check_index_q] <= scan_pending_q && scan_lo_eq_q && scan_hi_eq_q;
      end
      if (commit_accept) begin
        pending_q[commit_index] <= 1'b1;
        due_q[commit_index] <= due_lo_eq_q && due_hi_eq_q;
      end
      if (inst_clear_i) begin
        pending_q[inst_chan_i] <= 1'b0;
        due_q[inst_chan_i] <= 1'b0;
      end
    end
  end

  assign scan_read_o = scan_read;
  assign scan_addr_o = scan_index_q;
  assign scan_busy_o = scan_busy_q;
  assign commit_idle_o = (commit_state_q == CommitIdle);
  assign commit_done_o = (commit_state_q == CommitDecide);
  assign commit_accept_o = commit_accept;
  assign commit_index_o = commit_index;
  assign pending_o = pending_q;
  assign due_o = due_q;

  `HWK_ASSERT(scan_alone_a, scan_read |-> !commit_accept && !inst_clear_i, clk_i, rst_ni)
  `HWK_ASSERT(accept_on_decide_a, commit_accept |-> commit_state_q == CommitDecide, clk_i, rst_ni)
  `HWK_ASSERT(scan_in_range_a, scan_check_q |-> 32'(scan_check_index_q) < NumChannels, clk_i,
              rst_ni)

endmodule
