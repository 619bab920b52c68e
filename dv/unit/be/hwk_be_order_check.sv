`include "hwk_assert.svh"

module hwk_be_order_check
  import hwk_pkg::*;
  import hwk_be_pkg::*;
#(
    parameter int unsigned Depth = QueueDepth + 1 + RobDepth
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       be_valid_i,
    input logic       be_ready_o,
    input be_entry_t  be_entry_i,
    input logic       rob_valid_i,
    input logic       rob_pop_i,
    input rob_entry_t rob_head_i,
    input logic       done_pop_i
);

  localparam int unsigned SeqW = $clog2(Depth + 1);
  localparam int unsigned Slots = 2 ** SeqW;

  // entries by arrival number, from the queue's input to their release from the reorder buffer
  logic push;
  logic [SeqW-1:0] in_seq_q;
  logic [SeqW-1:0] done_seq_q;
  logic [SeqW-1:0] held;
  queue_word_t word_q[Slots];
  queue_word_t head;

  assign push = be_valid_i && be_ready_o;
  assign held = in_seq_q - done_seq_q;
  assign head = '{kind: rob_head_i.kind, chan: rob_head_i.chan, gen: rob_head_i.gen};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q   <= '0;
      done_seq_q <= '0;
    end else begin
      if (push) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      if (rob_pop_i) begin
        done_seq_q <= done_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      word_q[in_seq_q] <= '{kind: be_entry_i.kind, chan: be_entry_i.chan, gen: be_entry_i.gen};
    end
  end

  `HWK_ASSERT(order_held_a, 32'(held) <= Depth, clk_i, rst_ni)
  `HWK_ASSERT(order_release_a,
              rob_pop_i |-> rob_valid_i && (held != '0) && (head == word_q[done_seq_q]), clk_i,
              rst_ni)
  `HWK_ASSERT(order_retire_a,
              done_pop_i |-> rob_pop_i && (rob_head_i.kind == EntryDump) && !rob_head_i.stale,
              clk_i, rst_ni)

endmodule

bind hwk_be_top hwk_be_order_check u_order_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .be_valid_i (be_valid_i),
    .be_ready_o (be_ready_o),
    .be_entry_i (be_entry_i),
    .rob_valid_i(rob_valid),
    .rob_pop_i  (rob_pop),
    .rob_head_i (rob_head),
    .done_pop_i (done_pop)
);
