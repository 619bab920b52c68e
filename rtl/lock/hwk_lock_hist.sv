`include "hwk_assert.svh"

module hwk_lock_hist
  import hwk_lock_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  bin_t       [NumBins-1:0] hist_i,
    input  logic       [ TotalW-1:0] total_i,
    input  logic                     change_i,
    input  bin_index_t               bin_i,
    input  logic                     test_i,
    input  logic       [ TotalW-1:0] min_i,
    input  bin_t                     margin_i,
    output bin_t       [NumBins-1:0] hist_o,
    output logic       [ TotalW-1:0] total_o,
    output logic                     declare_o,
    output bin_index_t               best_o
);

  typedef struct packed {
    bin_t       best;
    bin_index_t index;
    bin_t       second;
  } rank_t;

  function automatic rank_t combine(rank_t low, rank_t high);
    rank_t result;
    if (high.best > low.best) begin
      result.best   = high.best;
      result.index  = high.index;
      result.second = (low.best > high.second) ? low.best : high.second;
    end else begin
      result.best   = low.best;
      result.index  = low.index;
      result.second = (high.best > low.second) ? high.best : low.second;
    end
    return result;
  endfunction

  // count the change
  bin_t [NumBins-1:0] hist_q1;
  logic [TotalW-1:0] total_q1;
  logic test_q1;
  logic [TotalW-1:0] min_q1;
  bin_t margin_q1;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < NumBins; k++) begin
      if (change_i && bin_i == bin_index_t'(k) && hist_i[k] != '1) begin
        hist_q1[k] <= hist_i[k] + 1'b1;
      end else begin
        hist_q1[k] <= hist_i[k];
      end
    end
    total_q1  <= (change_i && total_i != '1) ? total_i + 1'b1 : total_i;
    test_q1   <= test_i;
    min_q1    <= min_i;
    margin_q1 <= margin_i;
  end

  // ranking tree, two levels per stage
  rank_t [9:0] level1;
  rank_t [4:0] rank_q2;
  rank_t [2:0] level3;
  rank_t [1:0] rank_q3;
  rank_t top;

  always_comb begin
    for (int k = 0; k < 10; k++) begin
      level1[k] = combine('{hist_q1[2*k], bin_index_t'(2 * k), '0},
                          '{hist_q1[2*k+1], bin_index_t'(2 * k + 1), '0});
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 5; k++) begin
      rank_q2[k] <= combine(level1[2*k], level1[2*k+1]);
    end
  end

  assign level3[0] = combine(rank_q2[0], rank_q2[1]);
  assign level3[1] = combine(rank_q2[2], rank_q2[3]);
  assign level3[2] = rank_q2[4];

  always_ff @(posedge clk_i) begin
    rank_q3[0] <= combine(level3[0], level3[1]);
    rank_q3[1] <= level3[2];
  end

  assign top = combine(rank_q3[0], rank_q3[1]);

  // declaration test
  bin_t [NumBins-1:0] hist_q2;
  bin_t [NumBins-1:0] hist_q3;
  bin_t [NumBins-1:0] hist_q4;
  logic [TotalW-1:0] total_q2;
  logic [TotalW-1:0] total_q3;
  logic [TotalW-1:0] total_q4;
  logic [1:0] test_q;
  logic [1:0][TotalW-1:0] min_q;
  logic [1:0][BinW-1:0] margin_q;
  logic declare_q4;
  bin_index_t best_q4;

  always_ff @(posedge clk_i) begin
    hist_q2    <= hist_q1;
    hist_q3    <= hist_q2;
    hist_q4    <= hist_q3;
    total_q2   <= total_q1;
    total_q3   <= total_q2;
    total_q4   <= total_q3;
    test_q     <= {test_q[0], test_q1};
    min_q      <= {min_q[0], min_q1};
    margin_q   <= {margin_q[0], margin_q1};
    declare_q4 <= test_q[1] && (total_q3 >= min_q[1]) && (top.best - top.second >= margin_q[1]);
    best_q4    <= top.index;
  end

  assign hist_o    = hist_q4;
  assign total_o   = total_q4;
  assign declare_o = declare_q4;
  assign best_o    = best_q4;

  `HWK_ASSERT(bin_range_a, change_i |-> (bin_i < bin_index_t'(NumBins)), clk_i, rst_ni)
  `HWK_ASSERT(best_range_a, declare_o |-> (best_o < bin_index_t'(NumBins)), clk_i, rst_ni)

endmodule
