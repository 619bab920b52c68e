`include "hwk_assert.svh"

module hwk_lock_isqrt #(
    parameter  int unsigned RootW = 17,
    localparam int unsigned InW   = 2 * RootW
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [  InW-1:0] value_i,
    output logic [RootW-1:0] root_o
);

  localparam int unsigned RemW = InW + 1;

  // stage k decides root bit RootW-1-k
  logic [RootW-1:0][ RemW-1:0] rem_q;
  logic [RootW-1:0][RootW-1:0] root_q;

  for (genvar k = 0; k < RootW; k++) begin : g_stage
    localparam int unsigned Bit = RootW - 1 - k;

    logic [ RemW-1:0] rem_in;
    logic [RootW-1:0] root_in;
    logic [ RemW-1:0] trial;

    if (k == 0) begin : g_first
      assign rem_in  = RemW'(value_i);
      assign root_in = '0;
    end else begin : g_next
      assign rem_in  = rem_q[k-1];
      assign root_in = root_q[k-1];
    end

    assign trial = (RemW'(root_in) << (Bit + 1)) + (RemW'(1'b1) << (2 * Bit));

    always_ff @(posedge clk_i) begin
      if (rem_in >= trial) begin
        rem_q[k]  <= rem_in - trial;
        root_q[k] <= root_in | (RootW'(1'b1) << Bit);
      end else begin
        rem_q[k]  <= rem_in;
        root_q[k] <= root_in;
      end
    end
  end

  assign root_o = root_q[RootW-1];

  // the stages hold arbitrary values until the first input has passed through
  `HWK_ASSERT(remainder_bound_a, 1'b1 |-> ##RootW(rem_q[RootW-1] <= (RemW'(root_o) << 1)), clk_i,
              rst_ni)

endmodule
