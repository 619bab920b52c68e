// Stands in for the single-port RAM in proofs of control logic. The read data is left undriven,
// so the prover takes it as a free value on every cycle.
module hwk_ram_sp #(
    parameter  int unsigned Depth = 2048,
    parameter  int unsigned Width = 32,
    parameter  bit          HoldRead = 1'b1,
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

  logic unused;

  assign unused = ^{clk_i, rst_ni, en_i, we_i, addr_i, wdata_i};

endmodule
