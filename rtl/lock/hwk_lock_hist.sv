`include "hwk_assert.svh"

module hwk_lock_hist
  import hwk_lock_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     active_i,
    input  slot_t                    slot_i,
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

  localparam int unsigned BinsPerSlot = 4;
  localparam int unsigned RankSlots = NumBins / BinsPerSlot;
  localparam slot_t RankSlot = slot_t'(9);

  typedef struct packed {
    bin_t       best;
    bin_index_t index;
    bin_t       second;
  } rank_t;

  typedef bin_t [BinsPerSlot-1:0] group_t;

  // the lower index wins a tie, so low must hold the lower bins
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
  // The bins, the bumped bin and its select are registered on every cycle, so they are valid from
  // slot 2 on while the inputs are steady, and the ram output stays out of the ranking path.
  bin_t bumped;
  bin_t bumped_q;
  logic [NumBins-1:0] select_q;
  bin_t [NumBins-1:0] hist_q;
  bin_t [NumBins-1:0] hist;

  always_comb begin
    bumped = hist_i[bin_i];
    if (bumped != '1) begin
      bumped = bumped + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    hist_q   <= hist_i;
    bumped_q <= bumped;
    for (int unsigned k = 0; k < NumBins; k++) begin
      select_q[k] <= bin_i == bin_index_t'(k);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumBins; k++) begin
      hist[k] = (change_i && select_q[k]) ? bumped_q : hist_q[k];
    end
  end

  assign hist_o  = hist;
  assign total_o = (change_i && total_i != '1) ? total_i + 1'b1 : total_i;

  // rank four bins per slot from slot 9, test in slot 14
  // Each group is ranked one slot ahead, once as read and once with the bumped bin, because the
  // change is known only from slot 9. The change then selects one of the two registered ranks.
  function automatic rank_t rank_group(group_t values, int unsigned first);
    rank_t pair[2];
    for (int unsigned k = 0; k < 2; k++) begin
      pair[k] = combine(
          '{values[2*k], bin_index_t'(first + 2 * k), '0},
          '{values[2*k+1], bin_index_t'(first + 2 * k + 1), '0}
      );
    end
    return combine(pair[0], pair[1]);
  endfunction

  group_t read_bins;
  group_t bump_bins;
  rank_t read_rank_q;
  rank_t bump_rank_q;
  rank_t group_rank;
  rank_t rank_q;
  logic declare_q;
  bin_index_t best_q;
  int unsigned group;

  always_comb begin
    group = 32'(slot_i) + 1 - 32'(RankSlot);
    if (group >= RankSlots) begin
      group = 0;
    end
    for (int unsigned k = 0; k < BinsPerSlot; k++) begin
      read_bins[k] = hist_q[BinsPerSlot*group+k];
      bump_bins[k] = select_q[BinsPerSlot*group+k] ? bumped_q : hist_q[BinsPerSlot*group+k];
    end
  end

  always_ff @(posedge clk_i) begin
    read_rank_q <= rank_group(read_bins, BinsPerSlot * group);
    bump_rank_q <= rank_group(bump_bins, BinsPerSlot * group);
  end

  assign group_rank = change_i ? bump_rank_q : read_rank_q;

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      if (slot_i == RankSlot) begin
        rank_q <= group_rank;
      end else if (slot_i > RankSlot && slot_i < RankSlot + slot_t'(RankSlots)) begin
        rank_q <= combine(rank_q, group_rank);
      end else if (slot_i == RankSlot + slot_t'(RankSlots)) begin
        declare_q <= test_i && total_o >= min_i && rank_q.best - rank_q.second >= margin_i;
        best_q <= rank_q.index;
      end
    end
  end

  assign declare_o = declare_q;
  assign best_o    = best_q;

  `HWK_ASSERT(bin_range_a, change_i |-> select_q != '0, clk_i, rst_ni)
  `HWK_ASSERT(best_range_a,
              active_i && slot_i == '1 && declare_o |-> (best_o < bin_index_t'(NumBins)), clk_i,
              rst_ni)

endmodule
