`include "hwk_assert.svh"

module hwk_lock_log2
  import hwk_lock_pkg::*;
#(
    parameter int unsigned InW = 32
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [ InW-1:0] value_i,
    output logic [LogW-1:0] log_o
);

  localparam int unsigned ExpW = $clog2(InW);
  localparam int unsigned MantW = 6;
  localparam int unsigned FracW = 10;

  logic [InW-1:0] value_q;
  logic [ExpW-1:0] exp_d;
  logic [ExpW-1:0] exp_q;
  logic [ExpW-1:0] exp_qq;
  logic zero_q;
  logic zero_qq;
  logic [MantW-1:0] mant_q;
  logic [FracW-1:0] frac;
  logic [LogW-1:0] log_q;

  // leading one
  always_comb begin
    exp_d = '0;
    for (int unsigned k = 0; k < InW; k++) begin
      if (value_i[k]) begin
        exp_d = ExpW'(k);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    value_q <= value_i;
    exp_q   <= exp_d;
    zero_q  <= (value_i == '0);
  end

  // mantissa below the leading one
  always_ff @(posedge clk_i) begin
    mant_q  <= MantW'((value_q << (ExpW'(InW - 1) - exp_q)) >> (InW - 1 - MantW));
    exp_qq  <= exp_q;
    zero_qq <= zero_q;
  end

  hwk_lock_log2_table u_table (
      .index_i(mant_q),
      .value_o(frac)
  );

  always_ff @(posedge clk_i) begin
    log_q <= zero_qq ? '0 : {exp_qq, frac};
  end

  assign log_o = log_q;

  `HWK_ASSERT(zero_log_a, ($past(value_i, 3) == '0) |-> (log_o == '0), clk_i, rst_ni)

endmodule
