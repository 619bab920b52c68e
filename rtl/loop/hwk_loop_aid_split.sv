`include "hwk_assert.svh"

module hwk_loop_aid_split
  import hwk_pkg::*;
#(
    parameter int unsigned TagW = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic signed [    32:0] doppler_i,
    input  logic        [TagW-1:0] tag_i,
    output logic                   valid_o,
    output logic signed [    32:0] quot_o,
    output aid_rem_t               rem_o,
    output logic        [TagW-1:0] tag_o
);

  localparam int unsigned ScaledW = 39;
  localparam int unsigned RecipW = 39;
  localparam int unsigned RecipShift = 44;
  localparam int unsigned EstW = 34;
  localparam int unsigned MulLatency = 4;

  // ceil(2^44 / 77)
  localparam logic signed [RecipW-1:0] Recip = 39'sd228469948629;

  typedef logic signed [ScaledW-1:0] scaled_t;
  typedef logic signed [EstW-1:0] est_t;

  localparam scaled_t Modulus = scaled_t'(AidModulus);

  // scale by 60
  logic scaled_valid_q;
  scaled_t scaled_q;
  logic [TagW-1:0] scaled_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    scaled_q <= (ScaledW'(doppler_i) <<< 6) - (ScaledW'(doppler_i) <<< 2);
    scaled_tag_q <= tag_i;
  end

  // reciprocal multiply
  logic product_valid;
  logic signed [ScaledW+RecipW-1:0] product;
  scaled_t scaled_delay_q[MulLatency];
  logic [TagW-1:0] tag_delay_q[MulLatency];

  hwk_loop_mul #(
      .AW    (ScaledW),
      .BW    (RecipW),
      .Slices(4)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(scaled_valid_q),
      .a_i    (scaled_q),
      .b_i    (Recip),
      .valid_o(product_valid),
      .p_o    (product)
  );

  always_ff @(posedge clk_i) begin
    scaled_delay_q[0] <= scaled_q;
    tag_delay_q[0] <= scaled_tag_q;
    for (int unsigned k = 1; k < MulLatency; k++) begin
      scaled_delay_q[k] <= scaled_delay_q[k-1];
      tag_delay_q[k] <= tag_delay_q[k-1];
    end
  end

  // estimate and its multiple of 77
  logic [3:0] valid_q;
  est_t est_q[4];
  scaled_t scaled_tail_q[3];
  scaled_t part_a_q;
  scaled_t part_b_q;
  scaled_t rem_q[2];
  logic [TagW-1:0] tag_q[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], product_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    est_q[0] <= est_t'(product >>> RecipShift);
    scaled_tail_q[0] <= scaled_delay_q[MulLatency-1];
    tag_q[0] <= tag_delay_q[MulLatency-1];

    part_a_q <= (ScaledW'(est_q[0]) <<< 6) + (ScaledW'(est_q[0]) <<< 3);
    part_b_q <= (ScaledW'(est_q[0]) <<< 2) + ScaledW'(est_q[0]);
    est_q[1] <= est_q[0];
    scaled_tail_q[1] <= scaled_tail_q[0];
    tag_q[1] <= tag_q[0];

    rem_q[0] <= scaled_tail_q[1] - part_a_q;
    scaled_tail_q[2] <= part_b_q;
    est_q[2] <= est_q[1];
    tag_q[2] <= tag_q[1];

    rem_q[1] <= rem_q[0] - scaled_tail_q[2];
    est_q[3] <= est_q[2];
    tag_q[3] <= tag_q[2];
  end

  // one correction step either way
  logic out_valid_q;
  logic signed [32:0] quot_q;
  aid_rem_t rem_out_q;
  logic [TagW-1:0] out_tag_q;
  logic low;
  logic high;

  assign low  = (rem_q[1] < 0);
  assign high = (rem_q[1] >= Modulus);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q[3];
    end
  end

  always_ff @(posedge clk_i) begin
    if (low) begin
      quot_q <= 33'(est_q[3] - est_t'(1));
      rem_out_q <= aid_rem_t'(rem_q[1] + Modulus);
    end else if (high) begin
      quot_q <= 33'(est_q[3] + est_t'(1));
      rem_out_q <= aid_rem_t'(rem_q[1] - Modulus);
    end else begin
      quot_q <= 33'(est_q[3]);
      rem_out_q <= aid_rem_t'(rem_q[1]);
    end
    out_tag_q <= tag_q[3];
  end

  assign valid_o = out_valid_q;
  assign quot_o  = quot_q;
  assign rem_o   = rem_out_q;
  assign tag_o   = out_tag_q;

  `HWK_ASSERT_KNOWN(valid_known_a, {scaled_valid_q, valid_q, out_valid_q}, clk_i, rst_ni)
  `HWK_ASSERT(one_step_a, valid_q[3] |-> (rem_q[1] >= -Modulus) && (rem_q[1] < 2 * Modulus), clk_i,
              rst_ni)

endmodule
