module hwk_loop_add48
  import hwk_loop_pkg::*;
(
    input  logic  clk_i,
    input  wide_t a_i,
    input  wide_t b_i,
    output wide_t sum_o
);

  localparam int unsigned HalfW = WideW / 2;

  logic [  HalfW:0] low_q;
  logic [HalfW-1:0] high_a_q;
  logic [HalfW-1:0] high_b_q;
  logic [HalfW-1:0] high_q;
  logic [HalfW-1:0] low_out_q;

  // low half first, the carry crosses a register
  always_ff @(posedge clk_i) begin
    low_q <= {1'b0, a_i[HalfW-1:0]} + {1'b0, b_i[HalfW-1:0]};
    high_a_q <= $unsigned(a_i[WideW-1:HalfW]);
    high_b_q <= $unsigned(b_i[WideW-1:HalfW]);
    high_q <= high_a_q + high_b_q + HalfW'(low_q[HalfW]);
    low_out_q <= low_q[HalfW-1:0];
  end

  assign sum_o = $signed({high_q, low_out_q});

endmodule
