`include "hwk_assert.svh"

module hwk_sp_hist
  import hwk_pkg::*;
  import hwk_sp_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       pair_valid_i,
    input  band_pair_t                 pair_i,
    input  logic                       enable_i,
    input  logic       [  WindowW-1:0] window_i,
    input  logic       [BinIndexW-1:0] view_bin_i,
    output bin_count_t                 view_count_o,
    output logic       [         31:0] seq_o
);

  bin_count_t               counts_q       [NumBins];
  bin_count_t               counts_d       [NumBins];
  bin_count_t               view_q         [NumBins];
  logic       [NumBins-1:0] hit;
  logic       [WindowW-1:0] window_count_q;
  logic       [WindowW-1:0] window_last_q;
  logic       [       31:0] seq_q;
  logic                     running_q;
  logic                     start;
  logic                     count;
  logic                     window_done;

  assign start = enable_i && !running_q;
  assign count = running_q && enable_i && pair_valid_i;
  assign window_done = count && (window_count_q == window_last_q);

  // one bin per band and component
  always_comb begin
    hit = '0;
    if (count) begin
      hit[bin_index(1'b0, 1'b0, pair_i.l1.i)] = 1'b1;
      hit[bin_index(1'b0, 1'b1, pair_i.l1.q)] = 1'b1;
      hit[bin_index(1'b1, 1'b0, pair_i.l2.i)] = 1'b1;
      hit[bin_index(1'b1, 1'b1, pair_i.l2.q)] = 1'b1;
    end
    for (int unsigned b = 0; b < NumBins; b++) begin
      counts_d[b] = counts_q[b] + bin_count_t'(hit[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      window_count_q <= '0;
      window_last_q <= '0;
      seq_q <= '0;
      for (int unsigned b = 0; b < NumBins; b++) begin
        counts_q[b] <= '0;
        view_q[b]   <= '0;
      end
    end else begin
      running_q <= enable_i;
      if (start || window_done) begin
        window_count_q <= '0;
        window_last_q  <= window_i - 1'b1;
      end else if (count) begin
        window_count_q <= window_count_q + 1'b1;
      end

      if (window_done) begin
        seq_q <= seq_q + 1'b1;
      end

      for (int unsigned b = 0; b < NumBins; b++) begin
        if (start || window_done) begin
          counts_q[b] <= '0;
        end else begin
          counts_q[b] <= counts_d[b];
        end
        if (window_done) begin
          view_q[b] <= counts_d[b];
        end
      end
    end
  end

  assign view_count_o = view_q[view_bin_i];
  assign seq_o = seq_q;

  `HWK_ASSERT(window_bound_a, running_q |-> window_count_q <= window_last_q, clk_i, rst_ni)
  `HWK_ASSERT(window_range_a, 32'(window_i) >= 32'(WindowMin) && 32'(window_i) <= 32'(WindowMax),
              clk_i, rst_ni)

endmodule
