`include "hwk_assert.svh"

module hwk_sched_compare
  import hwk_pkg::*;
  import hwk_sched_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  sample_index_t sample_index_i,
    input  block_t        round_i,
    input  block_t        next_round_i,
    input  logic          epoch_next_valid_i,
    input  sample_index_t epoch_next_i,
    input  logic          snap_next_valid_i,
    input  sample_index_t snap_next_i,
    output logic          overrun_o,
    output logic          block_done_o,
    output logic          epoch_hit_o,
    output offset_t       epoch_offset_o,
    output logic          snap_hit_o,
    output offset_t       snap_offset_o
);

  localparam int unsigned HiW = BlockW - 32;

  // Every result compares registered operands in 32-bit halves and lags its
  // inputs by up to three cycles. The round sequence settles after each change
  // of the round before it uses them. The event blocks are compared bit by bit
  // into flops at the port and reduced behind them, so their hits keep a lag of
  // one cycle.
  block_t            written_q;
  logic    [   32:0] lag_lo_q;
  logic    [HiW-1:0] written_hi_q;
  logic    [HiW-1:0] round_hi_q;
  logic              overrun_q;
  logic              done_lo_q;
  logic              done_hi_gt_q;
  logic              done_hi_eq_q;
  logic              block_done_q;
  logic              epoch_seen_q;
  block_t            epoch_diff_q;
  offset_t           epoch_offset_q;
  logic              snap_seen_q;
  block_t            snap_diff_q;
  offset_t           snap_offset_q;
  logic    [HiW-1:0] lag_hi;

  assign lag_hi = written_hi_q - round_hi_q - HiW'(lag_lo_q[32]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      lag_lo_q <= '0;
      written_hi_q <= '0;
      round_hi_q <= '0;
      overrun_q <= 1'b0;
      done_lo_q <= 1'b0;
      done_hi_gt_q <= 1'b0;
      done_hi_eq_q <= 1'b0;
      block_done_q <= 1'b0;
      epoch_seen_q <= 1'b0;
      epoch_diff_q <= '0;
      epoch_offset_q <= '0;
      snap_seen_q <= 1'b0;
      snap_diff_q <= '0;
      snap_offset_q <= '0;
    end else begin
      written_q <= block_of(sample_index_i);

      // ring lag
      lag_lo_q <= {1'b0, written_q[31:0]} - {1'b0, round_i[31:0]};
      written_hi_q <= written_q[BlockW-1:32];
      round_hi_q <= round_i[BlockW-1:32];
      overrun_q <= (lag_hi != '0) || (lag_lo_q[31:0] >= RingLimit);

      // next block written
      done_lo_q <= written_q[31:0] > next_round_i[31:0];
      done_hi_gt_q <= written_q[BlockW-1:32] > next_round_i[BlockW-1:32];
      done_hi_eq_q <= written_q[BlockW-1:32] == next_round_i[BlockW-1:32];
      block_done_q <= done_hi_gt_q || (done_hi_eq_q && done_lo_q);

      // events in the round
      epoch_seen_q <= epoch_next_valid_i;
      epoch_diff_q <= block_of(epoch_next_i) ^ round_i;
      epoch_offset_q <= epoch_next_i[OffsetW-1:0];
      snap_seen_q <= snap_next_valid_i;
      snap_diff_q <= block_of(snap_next_i) ^ round_i;
      snap_offset_q <= snap_next_i[OffsetW-1:0];
    end
  end

  assign overrun_o = overrun_q;
  assign block_done_o = block_done_q;
  assign epoch_hit_o = epoch_seen_q && (epoch_diff_q == '0);
  assign epoch_offset_o = epoch_offset_q;
  assign snap_hit_o = snap_seen_q && (snap_diff_q == '0);
  assign snap_offset_o = snap_offset_q;

  `HWK_ASSERT_KNOWN(results_known_a, {overrun_o, block_done_o, epoch_hit_o, snap_hit_o}, clk_i,
                    rst_ni)

endmodule
