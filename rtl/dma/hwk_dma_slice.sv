`include "hwk_assert.svh"

module hwk_dma_slice #(
    parameter int unsigned Width = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  localparam int unsigned NumEntries = 2;
  localparam int unsigned NumGroups = 2;
  localparam int unsigned GroupW = (Width + NumGroups - 1) / NumGroups;

  logic [NumEntries-1:0][Width-1:0] entry_data_q;
  logic                             wr_ptr_q;
  logic [ NumGroups-1:0]            rd_ptr;
  logic                             out_valid_q;
  logic                             full_q;
  logic                             push;
  logic                             pop;

  // The port's ready reaches only the read pointer and the two fill flags.
  // The entries load from the writer side, and the read pointer selects the
  // one at the port, so the ready enables no wide register.
  assign push = in_valid_i && !full_q;
  assign pop  = out_valid_q && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= 1'b0;
      out_valid_q <= 1'b0;
      full_q      <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= !wr_ptr_q;
      end
      out_valid_q <= push || full_q || (out_valid_q && !out_ready_i);
      full_q      <= (push || full_q) && out_valid_q && !out_ready_i;
    end
  end

  // entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_data_q <= '0;
    end else if (push) begin
      entry_data_q[wr_ptr_q] <= in_data_i;
    end
  end

  // read pointer copies
  // The read pointer is kept for each half of the outputs as a pair of
  // one-hot selects, so an output is one and-or gate behind a select flop
  // with half the fanout. Keep stops synthesis from merging the copies.
  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    localparam int unsigned Low = g * GroupW;
    localparam int unsigned High = (Low + GroupW > Width) ? Width - 1 : Low + GroupW - 1;

    (* keep *) logic [NumEntries-1:0] select_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        select_q <= NumEntries'(1);
      end else if (pop) begin
        select_q <= {select_q[0], select_q[1]};
      end
    end

    assign rd_ptr[g] = select_q[1];
    assign out_data_o[High:Low] = ({(High - Low + 1) {select_q[0]}} & entry_data_q[0][High:Low])
                                | ({(High - Low + 1) {select_q[1]}} & entry_data_q[1][High:Low]);
  end

  assign in_ready_o  = !full_q;
  assign out_valid_o = out_valid_q;

  `HWK_ASSERT(out_hold_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o),
              clk_i, rst_ni)
  `HWK_ASSERT(full_only_on_stall_a, full_q |-> out_valid_q, clk_i, rst_ni)
  `HWK_ASSERT(pointers_a, wr_ptr_q == (rd_ptr[0] ^ (out_valid_q && !full_q)), clk_i, rst_ni)
  `HWK_ASSERT(pointer_copies_a, (rd_ptr == '0) || (rd_ptr == '1), clk_i, rst_ni)
  `HWK_ASSERT(select_one_hot_a, $onehot(g_group[0].select_q), clk_i, rst_ni)

endmodule
