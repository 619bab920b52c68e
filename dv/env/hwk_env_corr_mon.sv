`include "hwk_assert.svh"

module hwk_env_corr_mon
  import hwk_pkg::*;
  import hwk_env_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       visit_valid_i,
  input logic       visit_ready_o,
  input logic       wb_valid_o,
  input logic       wb_ready_i,
  input writeback_t wb_o,
  input logic       be_valid_o,
  input logic       be_ready_i,
  input be_entry_t  be_entry_o,
  input acc_t       be_acc_o,
  input logic       latch_valid_o,
  input latch_t     latch_o
);
  longint cycle = 0;

  always @(posedge clk_i) begin
    cycle = cycle + 1;
    if (rst_ni) begin
      if (be_valid_o && be_ready_i) begin
        mon_entries.push_back('{entry: be_entry_o, acc: be_acc_o, cycle: cycle});
      end
      if (latch_valid_o) begin
        mon_latches.push_back('{latch: latch_o, cycle: cycle});
      end
      if (wb_valid_o && wb_ready_i) begin
        mon_writebacks.push_back('{wb: wb_o, cycle: cycle});
      end
    end
  end

  // handshakes of the correlator's outputs
  `HWK_ASSERT(mon_be_stable, be_valid_o && !be_ready_i |=> be_valid_o && $stable(be_entry_o)
              && (be_entry_o.kind != EntryDump || $stable(be_acc_o)), clk_i, rst_ni)
  `HWK_ASSERT(mon_wb_stable, wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_o), clk_i,
              rst_ni)
  `HWK_ASSERT_KNOWN(mon_be_valid_known, be_valid_o, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(mon_latch_valid_known, latch_valid_o, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(mon_wb_valid_known, wb_valid_o, clk_i, rst_ni)
  `HWK_ASSERT(mon_be_entry_known, be_valid_o |-> !$isunknown(be_entry_o), clk_i, rst_ni)
  `HWK_ASSERT(mon_latch_known, latch_valid_o |-> !$isunknown(latch_o), clk_i, rst_ni)
endmodule
