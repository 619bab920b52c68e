`include "hwk_assert.svh"

module hwk_be_regs
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  reg_req_t    reg_req_i,
    output reg_rsp_t    reg_rsp_o,
    output reg_req_t    lock_req_o,
    input  reg_rsp_t    lock_rsp_i,
    output coef_write_t coef_write_o,
    output carr_rate_t  l2_if_rate_o
);

  coef_set_t [NumCoefSets-1:0] coef_q;
  carr_rate_t l2_if_rate_q;
  reg_rsp_t rsp_q;
  logic coef_write_valid_q;
  coef_write_t coef_write_q;
  logic forward_q;
  logic lock_valid_q;
  reg_req_t lock_req_q;

  logic in_lock_range;
  logic in_coef_range;
  logic [2:0] set_index;
  logic [2:0] gain_index;
  logic word_aligned;
  logic full_word;
  logic is_coef;
  logic is_l2_if;
  coef_t coef_read;
  coef_set_t coef_new;

  // decode
  assign in_lock_range = (reg_req_i.addr[15:8] == LockBase[15:8]);
  assign in_coef_range = (reg_req_i.addr[15:8] == CoefBase[15:8]);
  assign set_index = reg_req_i.addr[7:5];
  assign gain_index = reg_req_i.addr[4:2];
  assign word_aligned = (reg_req_i.addr[1:0] == 2'b00);
  assign full_word = !reg_req_i.write || (reg_req_i.wstrb == 4'hF);
  assign is_coef = in_coef_range && word_aligned && (32'(gain_index) < NumGains);
  assign is_l2_if = (reg_req_i.addr == L2IfRateAddr);

  // only gains 0 to 6 exist in a set
  always_comb begin
    coef_read = '0;
    for (int unsigned g = 0; g < NumGains; g++) begin
      if (32'(gain_index) == g) coef_read = coef_q[set_index][g];
    end
  end

  // a write sends the whole set with its new gain
  always_comb begin
    coef_new = coef_q[set_index];
    for (int unsigned g = 0; g < NumGains; g++) begin
      if (32'(gain_index) == g) coef_new[g] = coef_t'(reg_req_i.wdata[$bits(coef_t)-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
      l2_if_rate_q <= '0;
      rsp_q <= '0;
      forward_q <= 1'b0;
      lock_valid_q <= 1'b0;
      coef_write_valid_q <= 1'b0;
    end else begin
      rsp_q <= '0;
      coef_write_valid_q <= 1'b0;
      lock_valid_q <= reg_req_i.valid && in_lock_range;
      if (reg_req_i.valid && in_lock_range) begin
        forward_q <= 1'b1;
      end else if (forward_q && lock_rsp_i.ready) begin
        forward_q <= 1'b0;
        rsp_q <= lock_rsp_i;
      end

      if (reg_req_i.valid && !in_lock_range) begin
        rsp_q.ready <= 1'b1;
        if (!full_word || !(is_coef || is_l2_if)) begin
          rsp_q.error <= 1'b1;
        end else if (reg_req_i.write) begin
          if (is_coef) begin
            coef_q[set_index][gain_index] <= coef_t'(reg_req_i.wdata[$bits(coef_t)-1:0]);
            coef_write_valid_q <= 1'b1;
          end else begin
            l2_if_rate_q <= carr_rate_t'(reg_req_i.wdata);
          end
        end else if (is_coef) begin
          rsp_q.rdata <= 32'(coef_read);
        end else begin
          rsp_q.rdata <= $unsigned(l2_if_rate_q);
        end
      end
    end
  end

  // coefficient writes also go to the arithmetic part's copy
  always_ff @(posedge clk_i) begin
    coef_write_q <= '{valid: 1'b0, set_index: set_index, value: coef_new};
  end

  // requests to the lock part and its answers pass through flops
  always_ff @(posedge clk_i) begin
    if (reg_req_i.valid && in_lock_range) begin
      lock_req_q <= reg_req_i;
    end
  end

  always_comb begin
    lock_req_o = lock_req_q;
    lock_req_o.valid = lock_valid_q;
  end

  assign reg_rsp_o = rsp_q;
  always_comb begin
    coef_write_o = coef_write_q;
    coef_write_o.valid = coef_write_valid_q;
  end
  assign l2_if_rate_o = l2_if_rate_q;

  `HWK_ASSERT(one_request_at_a_time_a, reg_req_i.valid |-> !forward_q, clk_i, rst_ni)
  `HWK_ASSERT(local_answer_idle_a, forward_q |-> !rsp_q.ready, clk_i, rst_ni)

endmodule
