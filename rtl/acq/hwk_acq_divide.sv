`include "hwk_assert.svh"

module hwk_acq_divide #(
    parameter  int unsigned NumW    = 26,
    parameter  int unsigned Divisor = 1023,
    localparam int unsigned RemW    = $clog2(Divisor)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    input  logic [NumW-1:0] num_i,
    output logic            done_o,
    output logic [NumW-1:0] quot_o,
    output logic [RemW-1:0] rem_o
);

  localparam int unsigned CountW = $clog2(NumW + 1);

  logic busy_q;
  logic done_q;
  logic [CountW-1:0] count_q;
  logic [NumW-1:0] num_q;
  logic [NumW-1:0] quot_q;
  logic [RemW-1:0] rem_q;
  logic [RemW:0] trial;
  logic fits;

  // one quotient bit per cycle, most significant first
  assign trial = {rem_q, num_q[NumW-1]};
  assign fits  = (trial >= (RemW + 1)'(Divisor));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= busy_q && (count_q == CountW'(1));
      if (start_i) begin
        busy_q  <= 1'b1;
        count_q <= CountW'(NumW);
      end else if (busy_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      num_q  <= num_i;
      quot_q <= '0;
      rem_q  <= '0;
    end else if (busy_q) begin
      num_q  <= num_q << 1;
      quot_q <= {quot_q[NumW-2:0], fits};
      rem_q  <= fits ? RemW'(trial - (RemW + 1)'(Divisor)) : RemW'(trial);
    end
  end

  assign done_o = done_q;
  assign quot_o = quot_q;
  assign rem_o  = rem_q;

  `HWK_ASSERT(no_start_while_busy_a, start_i |-> !busy_q, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ctrl_known_a, {busy_q, done_q}, clk_i, rst_ni)

endmodule
