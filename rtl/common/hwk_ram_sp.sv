`include "hwk_assert.svh"

// single-port ram with one-cycle read latency; maps to the pdk macros in syn/
module hwk_ram_sp #(
  parameter int unsigned Depth = 2048,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q [Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  `HWK_ASSERT(addr_in_range_a, en_i |-> (32'(addr_i) < Depth), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ctrl_known_a, {en_i, we_i}, clk_i, rst_ni)

endmodule
