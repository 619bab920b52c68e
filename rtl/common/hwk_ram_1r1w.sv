`include "hwk_assert.svh"

// flop array with one read and one write port; a read of the address being
// written returns the old contents
module hwk_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i
);

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  `HWK_ASSERT(raddr_in_range_a, re_i |-> (32'(raddr_i) < Depth), clk_i, rst_ni)
  `HWK_ASSERT(waddr_in_range_a, we_i |-> (32'(waddr_i) < Depth), clk_i, rst_ni)

endmodule
