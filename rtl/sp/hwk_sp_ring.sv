`include "hwk_assert.svh"

module hwk_sp_ring
  import hwk_pkg::*;
  import hwk_sp_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          pair_valid_i,
    input  band_pair_t    pair_i,
    output sample_index_t sample_index_o,
    input  logic          ring_req_valid_i,
    output logic          ring_req_ready_o,
    input  ring_req_t     ring_req_i,
    output logic          ring_valid_o,
    output sample_duo_t   ring_data_o
);

  // write side: the partial word is rewritten with every sample
  logic [         31:0] l1_word_q;
  logic [         31:0] l2_word_q;
  logic [         31:0] l1_word;
  logic [         31:0] l2_word;
  logic [         31:0] index_lo_q;
  logic [         31:0] index_lo_out_q;
  logic [         31:0] index_hi_q;
  logic                 index_carry_q;
  logic [          1:0] lane;
  logic [RingAddrW-1:0] write_addr;

  assign lane = index_lo_q[1:0];
  assign write_addr = index_lo_q[RingAddrW+1:2];

  always_comb begin
    l1_word = l1_word_q;
    l2_word = l2_word_q;
    l1_word[{lane, 3'b000}+:8] = pair_i.l1;
    l2_word[{lane, 3'b000}+:8] = pair_i.l2;
  end

  // the high word follows one cycle behind, and the output waits for it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_word_q <= '0;
      l2_word_q <= '0;
      index_lo_q <= '0;
      index_lo_out_q <= '0;
      index_hi_q <= '0;
      index_carry_q <= 1'b0;
    end else begin
      index_carry_q <= pair_valid_i && (index_lo_q == '1);
      index_hi_q <= index_hi_q + 32'(index_carry_q);
      index_lo_out_q <= index_lo_q;
      if (pair_valid_i) begin
        l1_word_q  <= l1_word;
        l2_word_q  <= l2_word;
        index_lo_q <= index_lo_q + 1'b1;
      end
    end
  end

  assign sample_index_o = {index_hi_q, index_lo_out_q};

  // stream requests: one running, one waiting
  logic                       up_q;
  logic                       pend_valid_q;
  logic                       pend_valid_d;
  logic                       req_ready_q;
  ring_req_t                  pend_q;
  logic                       cur_active_q;
  ring_req_t                  cur_q;
  logic      [WordIndexW-1:0] cur_word_q;
  logic                       read_issue;
  logic                       read_last;
  logic                       cur_load;
  logic                       read_pending_q;
  band_e                      read_band_q;
  logic      [ RingAddrW-1:0] read_addr;

  localparam int unsigned PrefetchCountW = $clog2(PrefetchWords + 1);

  logic                      prefetch_in_ready;
  logic                      prefetch_valid;
  logic                      prefetch_pop;
  logic [              31:0] prefetch_word;
  logic [PrefetchCountW-1:0] prefetch_count;
  logic [              31:0] read_word;

  assign ring_req_ready_o = req_ready_q;
  assign read_issue = cur_active_q && !pair_valid_i &&
      (32'(prefetch_count) + 32'(read_pending_q) < PrefetchWords);
  assign read_last = read_issue && (cur_word_q == '1);
  assign cur_load = pend_valid_q && (!cur_active_q || read_last);
  assign read_addr = {cur_q.ring_block, cur_word_q};

  always_comb begin
    pend_valid_d = pend_valid_q;
    if (ring_req_valid_i && ring_req_ready_o) begin
      pend_valid_d = 1'b1;
    end else if (cur_load) begin
      pend_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
      req_ready_q <= 1'b0;
      pend_valid_q <= 1'b0;
      pend_q <= '0;
      cur_active_q <= 1'b0;
      cur_q <= '0;
      cur_word_q <= '0;
      read_pending_q <= 1'b0;
      read_band_q <= BandL1;
    end else begin
      up_q <= 1'b1;
      req_ready_q <= !pend_valid_d;
      pend_valid_q <= pend_valid_d;
      // loaded on ready alone, which keeps the valid input off the wide enable
      if (ring_req_ready_o) begin
        pend_q <= ring_req_i;
      end

      if (cur_load) begin
        cur_active_q <= 1'b1;
        cur_q <= pend_q;
        cur_word_q <= '0;
      end else if (read_last) begin
        cur_active_q <= 1'b0;
      end else if (read_issue) begin
        cur_word_q <= cur_word_q + 1'b1;
      end

      read_pending_q <= read_issue;
      if (read_issue) begin
        read_band_q <= cur_q.band;
      end
    end
  end

  // rings, written in both bands at once
  logic [31:0] l1_read_word;
  logic [31:0] l2_read_word;

  hwk_ram_sp #(
      .Depth(RingWords),
      .Width(32)
  ) u_l1_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (pair_valid_i || (read_issue && (cur_q.band == BandL1))),
      .we_i   (pair_valid_i),
      .addr_i (pair_valid_i ? write_addr : read_addr),
      .wdata_i(l1_word),
      .rdata_o(l1_read_word)
  );

  hwk_ram_sp #(
      .Depth(RingWords),
      .Width(32)
  ) u_l2_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (pair_valid_i || (read_issue && (cur_q.band == BandL2))),
      .we_i   (pair_valid_i),
      .addr_i (pair_valid_i ? write_addr : read_addr),
      .wdata_i(l2_word),
      .rdata_o(l2_read_word)
  );

  assign read_word = (read_band_q == BandL2) ? l2_read_word : l1_read_word;

  // prefetch buffer and beat output
  hwk_fifo_sync #(
      .Width(32),
      .Depth(PrefetchWords)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_pending_q),
      .in_ready_o (prefetch_in_ready),
      .in_data_i  (read_word),
      .out_valid_o(prefetch_valid),
      .out_ready_i(prefetch_pop),
      .out_data_o (prefetch_word),
      .count_o    (prefetch_count)
  );

  logic        upper_half_q;
  logic        ring_valid_q;
  sample_duo_t ring_data_q;

  assign prefetch_pop = prefetch_valid && upper_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_half_q <= 1'b0;
      ring_valid_q <= 1'b0;
      ring_data_q  <= '0;
    end else begin
      ring_valid_q <= prefetch_valid;
      if (prefetch_valid) begin
        ring_data_q  <= upper_half_q ? prefetch_word[31:16] : prefetch_word[15:0];
        upper_half_q <= !upper_half_q;
      end
    end
  end

  assign ring_valid_o = ring_valid_q;
  assign ring_data_o  = ring_data_q;

  `HWK_ASSERT(index_step_a, (sample_index_o == $past(sample_index_o)) || (sample_index_o == $past
              (sample_index_o) + 1), clk_i, rst_ni)
  `HWK_ASSERT(prefetch_room_a, read_pending_q |-> prefetch_in_ready, clk_i, rst_ni)
  `HWK_ASSERT(req_hold_a, ring_req_valid_i && !ring_req_ready_o |=> ring_req_valid_i && $stable
                          (ring_req_i), clk_i, rst_ni)
  `HWK_ASSERT(write_first_a, pair_valid_i |-> !read_issue, clk_i, rst_ni)
  `HWK_ASSERT(ready_mirror_a, up_q |-> ring_req_ready_o != pend_valid_q, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ring_valid_known_a, ring_valid_o, clk_i, rst_ni)

endmodule
