`include "hwk_assert.svh"

module hwk_disc_top
  import hwk_pkg::*;
  import hwk_disc_pkg::*;
#(
    parameter int unsigned TagW = 6
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic             costas_i,
    input  iq_t              prompt_i,
    input  iq_t              early_i,
    input  iq_t              late_i,
    input  logic             prev_valid_i,
    input  iq_t              prev_i,
    input  logic  [TagW-1:0] tag_i,
    output logic             valid_o,
    output disc_t            phase_err_o,
    output disc_t            code_err_o,
    output disc_t            freq_err_o,
    output logic  [TagW-1:0] tag_o
);

  localparam int unsigned NormW = 16;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ProductW = 2 * NormW;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned NumVectors = 4;
  localparam int unsigned Spacing = 16;
  localparam int unsigned CordicLatency = 18;
  localparam int unsigned QuotLatency = 18;
  localparam int unsigned OutLatency = 54;
  localparam int unsigned SlotW = 2;
  localparam int unsigned CordicTagW = SlotW + 1 + TagW;

  typedef enum logic [SlotW-1:0] {
    VecPrompt = 2'd0,
    VecFreq   = 2'd1,
    VecEarly  = 2'd2,
    VecLate   = 2'd3
  } vec_slot_e;

  typedef struct packed {
    vec_t x;
    vec_t y;
  } vector_t;

  typedef logic signed [NormW-1:0] norm_t;
  typedef logic signed [ProductW-1:0] product_t;

  function automatic vec_t abs_vec(logic signed [AccW-1:0] value);
    return value[AccW-1] ? -vec_t'(value) : vec_t'(value);
  endfunction

  function automatic vec_t signed_by(logic signed [AccW-1:0] value, logic negate);
    return negate ? -vec_t'(value) : vec_t'(value);
  endfunction

  // carrier vector, two-quadrant unless in cl mode
  function automatic vector_t carrier_vector(iq_t p, logic costas);
    vector_t v;
    if (costas) begin
      v.x = abs_vec(p.i);
      v.y = signed_by(p.q, p.i[AccW-1]);
    end else begin
      v.x = vec_t'(p.i);
      v.y = vec_t'(p.q);
    end
    return v;
  endfunction

  // operands, the vectors and tags held until the next dump
  logic [OutLatency-1:0] valid_q;
  logic costas_q;
  logic prev_valid_q;
  logic [TagW-1:0] tag_q;
  vector_t carrier_q;
  vector_t early_q;
  vector_t late_q;
  iq_t cur_q;
  iq_t prev_q;
  logic [AccW-1:0] magnitude_q[NumVectors];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[OutLatency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      costas_q <= costas_i;
      prev_valid_q <= prev_valid_i;
      tag_q <= tag_i;
      carrier_q <= carrier_vector(prompt_i, costas_i);
      early_q <= '{x: vec_t'(early_i.i), y: vec_t'(early_i.q)};
      late_q <= '{x: vec_t'(late_i.i), y: vec_t'(late_i.q)};
    end
    cur_q <= prompt_i;
    prev_q <= prev_i;
    magnitude_q[0] <= $unsigned(AccW'(abs_vec(prompt_i.i)));
    magnitude_q[1] <= $unsigned(AccW'(abs_vec(prompt_i.q)));
    magnitude_q[2] <= $unsigned(AccW'(abs_vec(prev_i.i)));
    magnitude_q[3] <= $unsigned(AccW'(abs_vec(prev_i.q)));
  end

  // common exponent of the two prompts
  logic [AccW-1:0] span_q;
  iq_t cur2_q;
  iq_t prev2_q;

  always_ff @(posedge clk_i) begin
    span_q  <= magnitude_q[0] | magnitude_q[1] | magnitude_q[2] | magnitude_q[3];
    cur2_q  <= cur_q;
    prev2_q <= prev_q;
  end

  // shift that brings the largest value into 16 bits
  logic [ShiftW-1:0] shift_d;
  logic [ShiftW-1:0] shift_q;
  iq_t cur3_q;
  iq_t prev3_q;

  always_comb begin
    shift_d = '0;
    for (int unsigned b = NormW - 1; b < AccW; b++) begin
      if (span_q[b]) begin
        shift_d = ShiftW'(b - (NormW - 2));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    shift_q <= shift_d;
    cur3_q  <= cur2_q;
    prev3_q <= prev2_q;
  end

  // normalized prompts
  norm_t prev_i_q;
  norm_t prev_q_q;
  norm_t cur_i_q;
  norm_t cur_q_q;

  always_ff @(posedge clk_i) begin
    prev_i_q <= norm_t'(prev3_q.i >>> shift_q);
    prev_q_q <= norm_t'(prev3_q.q >>> shift_q);
    cur_i_q  <= norm_t'(cur3_q.i >>> shift_q);
    cur_q_q  <= norm_t'(cur3_q.q >>> shift_q);
  end

  // cross and dot products on one multiplier, in the order ac, bd, ad, bc
  localparam int unsigned ProductStart = 4;
  localparam int unsigned DotDone = ProductStart + MulLatency + 2;
  localparam int unsigned CrossDone = DotDone + 2;

  logic product_issue;
  norm_t product_a;
  norm_t product_b;
  logic product_valid;
  product_t product;

  assign product_issue = |valid_q[ProductStart+NumVectors-2:ProductStart-1];

  always_comb begin
    product_a = prev_i_q;
    product_b = cur_i_q;
    if (valid_q[ProductStart]) begin
      product_a = prev_q_q;
      product_b = cur_q_q;
    end else if (valid_q[ProductStart+1]) begin
      product_b = cur_q_q;
    end else if (valid_q[ProductStart+2]) begin
      product_a = prev_q_q;
    end
  end

  hwk_loop_mul #(
      .AW(NormW),
      .BW(NormW)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(product_issue),
      .a_i    (product_a),
      .b_i    (product_b),
      .valid_o(product_valid),
      .p_o    (product)
  );

  // dot and cross sums, each from a product held one cycle
  product_t first_q;
  vec_t dot_q;
  vec_t cross_q;

  always_ff @(posedge clk_i) begin
    first_q <= product;
    if (valid_q[DotDone-2]) begin
      dot_q <= vec_t'(first_q) + vec_t'(product);
    end
    if (valid_q[CrossDone-2]) begin
      cross_q <= vec_t'(first_q) - vec_t'(product);
    end
  end

  // The four vectors go into the cordic in consecutive cycles, which its ring always accepts,
  // and the frequency vector goes last, as soon as the products are in.
  localparam int unsigned Ready = CrossDone;
  localparam int unsigned IssueFreq = Ready;
  localparam int unsigned IssuePrompt = Ready - 1;
  localparam int unsigned IssueLate = Ready - 2;
  localparam int unsigned IssueEarly = Ready - 3;

  vector_t freq_vector;
  vector_t issue_vector;
  logic issue_valid;
  vec_slot_e issue_slot;

  always_comb begin
    if (costas_q) begin
      freq_vector.x = dot_q[VecW-1] ? -dot_q : dot_q;
      freq_vector.y = dot_q[VecW-1] ? -cross_q : cross_q;
    end else begin
      freq_vector.x = dot_q;
      freq_vector.y = cross_q;
    end
  end

  always_comb begin
    issue_valid  = 1'b1;
    issue_slot   = VecEarly;
    issue_vector = early_q;
    if (valid_q[IssueLate-1]) begin
      issue_slot   = VecLate;
      issue_vector = late_q;
    end else if (valid_q[IssuePrompt-1]) begin
      issue_slot   = VecPrompt;
      issue_vector = carrier_q;
    end else if (valid_q[IssueFreq-1]) begin
      issue_slot   = VecFreq;
      issue_vector = freq_vector;
    end else if (!valid_q[IssueEarly-1]) begin
      issue_valid = 1'b0;
    end
  end

  // cordic
  logic cordic_valid;
  disc_t cordic_angle;
  mag_t cordic_mag;
  logic [CordicTagW-1:0] cordic_tag;
  vec_slot_e cordic_slot;

  hwk_disc_cordic #(
      .TagW(CordicTagW)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue_valid),
      .x_i    (issue_vector.x),
      .y_i    (issue_vector.y),
      .tag_i  ({issue_slot, prev_valid_q, tag_q}),
      .valid_o(cordic_valid),
      .angle_o(cordic_angle),
      .mag_o  (cordic_mag),
      .tag_o  (cordic_tag)
  );

  assign cordic_slot = vec_slot_e'(cordic_tag[CordicTagW-1:TagW+1]);

  // collect the results
  disc_t phase_q;
  disc_t freq_q;
  mag_t  early_mag_q;
  logic  quot_valid;

  always_ff @(posedge clk_i) begin
    if (cordic_valid && (cordic_slot == VecPrompt)) begin
      phase_q <= cordic_angle;
    end
    // the first dump after an install has no previous prompt
    if (cordic_valid && (cordic_slot == VecFreq)) begin
      freq_q <= cordic_tag[TagW] ? cordic_angle : disc_t'(0);
    end
    if (cordic_valid && (cordic_slot == VecEarly)) begin
      early_mag_q <= cordic_mag;
    end
  end

  assign quot_valid = cordic_valid && (cordic_slot == VecLate);

  // code discriminator
  localparam int unsigned QuotTagW = TagW;

  logic [QuotTagW-1:0] quot_tag;
  logic quot_out_valid;
  disc_t quot_ratio;

  hwk_disc_quot #(
      .TagW(QuotTagW)
  ) u_quot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(quot_valid),
      .early_i(early_mag_q),
      .late_i (cordic_mag),
      .tag_i  (cordic_tag[TagW-1:0]),
      .valid_o(quot_out_valid),
      .ratio_o(quot_ratio),
      .tag_o  (quot_tag)
  );

  // The errors leave OutLatency cycles after the dump, which the back end's slot timing is
  // built around. The angles are held from just before the next dump's angles arrive.
  localparam int unsigned QuotDone = IssueLate + CordicLatency + QuotLatency;
  localparam int unsigned Capture = IssuePrompt + CordicLatency + Spacing - 1;

  disc_t phase_out_q;
  disc_t freq_out_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[Capture-1]) begin
      phase_out_q <= phase_q;
      freq_out_q  <= freq_q;
    end
  end

  assign valid_o = valid_q[OutLatency-1];
  assign phase_err_o = phase_out_q;
  assign code_err_o = quot_ratio;
  assign freq_err_o = freq_out_q;
  assign tag_o = quot_tag;

  `HWK_ASSERT(spacing_a, valid_i |-> (valid_q[Spacing-2:0] == '0), clk_i, rst_ni)
  `HWK_ASSERT(
      products_aligned_a,
      product_valid == |valid_q[ProductStart+MulLatency+NumVectors-2:ProductStart+MulLatency-1],
      clk_i, rst_ni)
  `HWK_ASSERT(quot_done_a, quot_out_valid == valid_q[QuotDone-1], clk_i, rst_ni)

endmodule
