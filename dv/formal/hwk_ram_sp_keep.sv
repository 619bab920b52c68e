// Stands in for the single-port RAM in proofs. Only the low KeepW bits of each word are stored
// and the rest read as zero, so a wrapper must drive zero above them.
module hwk_ram_sp #(
    parameter  int unsigned Depth = 2048,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned KeepW = (Width < 8) ? Width : 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  logic [KeepW-1:0] mem_q  [Depth];
  logic [KeepW-1:0] rdata_q;
  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= wdata_i[KeepW-1:0];
    end
    if (en_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = Width'(rdata_q);

  always_comb begin
    if (rst_ni) begin
      assert (!en_i || (32'(addr_i) < Depth));
    end
  end

endmodule
