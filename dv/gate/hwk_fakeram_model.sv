// Behavioural models of the platform RAM macros for netlist simulation. A
// read returns the word one clock later. A write or an idle cycle leaves the
// output unknown, and an unknown enable, write or address corrupts the
// array, so a netlist that relies on either shows x.

module hwk_fakeram_model #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && (^{we_in, addr_in} === 1'bx)) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        mem[i] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in === 1'b1) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  hwk_fakeram_model #(
      .Depth(64),
      .Width(256)
  ) u_model (
      .*
  );

endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  hwk_fakeram_model #(
      .Depth(256),
      .Width(32)
  ) u_model (
      .*
  );

endmodule

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  hwk_fakeram_model #(
      .Depth(256),
      .Width(64)
  ) u_model (
      .*
  );

endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  hwk_fakeram_model #(
      .Depth(256),
      .Width(256)
  ) u_model (
      .*
  );

endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  hwk_fakeram_model #(
      .Depth(2048),
      .Width(39)
  ) u_model (
      .*
  );

endmodule
