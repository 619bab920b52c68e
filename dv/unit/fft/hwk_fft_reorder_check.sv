`include "hwk_assert.svh"

module hwk_fft_reorder_check
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_first_i,
    input frame_ctl_t in_ctl_i,
    input logic       out_first_o,
    input frame_ctl_t out_ctl_o
);

  localparam int unsigned Latency = ReorderLatency;
  localparam int unsigned SinceW = 11;
  localparam logic [SinceW-1:0] SinceMax = '1;

  function automatic logic [SinceW-1:0] older(logic [SinceW-1:0] since);
    return (since == SinceMax) ? since : since + 1'b1;
  endfunction

  // the newest two frames in, each with the cycles since its word 0
  logic                    cur_q;
  logic                    prev_q;
  logic       [SinceW-1:0] cur_since_q;
  logic       [SinceW-1:0] prev_since_q;
  frame_ctl_t              cur_ctl_q;
  frame_ctl_t              prev_ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q        <= 1'b0;
      prev_q       <= 1'b0;
      cur_since_q  <= '0;
      prev_since_q <= '0;
      cur_ctl_q    <= '0;
      prev_ctl_q   <= '0;
    end else begin
      if (in_first_i) begin
        cur_q        <= 1'b1;
        prev_q       <= cur_q;
        cur_since_q  <= SinceW'(1);
        prev_since_q <= older(cur_since_q);
        cur_ctl_q    <= in_ctl_i;
        prev_ctl_q   <= cur_ctl_q;
      end else begin
        cur_since_q  <= older(cur_since_q);
        prev_since_q <= older(prev_since_q);
      end
    end
  end

  logic cur_out;
  logic prev_out;

  assign cur_out  = cur_q && (32'(cur_since_q) == Latency);
  assign prev_out = prev_q && (32'(prev_since_q) == Latency);

  `HWK_ASSERT(reorder_first_a, out_first_o == (cur_out || prev_out), clk_i, rst_ni)
  `HWK_ASSERT(reorder_cur_a, cur_out |-> (out_ctl_o == cur_ctl_q), clk_i, rst_ni)
  `HWK_ASSERT(reorder_prev_a, prev_out |-> (out_ctl_o == prev_ctl_q), clk_i, rst_ni)

endmodule

bind hwk_fft_reorder hwk_fft_reorder_check u_check (.*);
