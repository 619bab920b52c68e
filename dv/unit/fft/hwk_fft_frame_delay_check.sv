`include "hwk_assert.svh"

module hwk_fft_frame_delay_check
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter int unsigned Delay = 1
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        first_i,
    input frame_ctl_t  ctl_i,
    input logic        valid_o,
    input logic        first_o,
    input word_index_t index_o,
    input frame_ctl_t  ctl_o
);

  localparam int unsigned SinceW = 10;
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
    end else if (first_i) begin
      cur_q        <= 1'b1;
      prev_q       <= cur_q;
      cur_since_q  <= SinceW'(1);
      prev_since_q <= older(cur_since_q);
      cur_ctl_q    <= ctl_i;
      prev_ctl_q   <= cur_ctl_q;
    end else begin
      cur_since_q  <= older(cur_since_q);
      prev_since_q <= older(prev_since_q);
    end
  end

  // expected output frame
  logic              cur_out;
  logic              prev_out;
  logic [SinceW-1:0] cur_word;
  logic [SinceW-1:0] prev_word;

  assign cur_word  = cur_since_q - SinceW'(Delay);
  assign prev_word = prev_since_q - SinceW'(Delay);
  assign cur_out   = cur_q && (32'(cur_since_q) >= Delay) && (32'(cur_word) < FftWords);
  assign prev_out  = prev_q && (32'(prev_since_q) >= Delay) && (32'(prev_word) < FftWords);

  `HWK_ASSERT(frame_spacing_a, first_i |-> !cur_q || (32'(cur_since_q) >= FftWords), clk_i, rst_ni)
  `HWK_ASSERT(frame_valid_a, valid_o == (cur_out || prev_out), clk_i, rst_ni)
  `HWK_ASSERT(frame_first_a,
              first_o == ((cur_out && (cur_word == '0)) || (prev_out && (prev_word == '0))), clk_i,
              rst_ni)
  `HWK_ASSERT(frame_cur_a, cur_out |-> (ctl_o == cur_ctl_q) && (32'(index_o) == 32'(cur_word)),
              clk_i, rst_ni)
  `HWK_ASSERT(frame_prev_a, prev_out |-> (ctl_o == prev_ctl_q) && (32'(index_o) == 32'(prev_word)),
              clk_i, rst_ni)

endmodule

bind hwk_fft_frame_delay hwk_fft_frame_delay_check #(.Delay(Delay)) u_check (.*);
