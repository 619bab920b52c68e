`include "hwk_assert.svh"

// single-port ram with one-cycle read latency and no write mask
module hwk_ram_sp #(
    parameter  int unsigned Depth    = 2048,
    parameter  int unsigned Width    = 32,
    parameter  bit          HoldRead = 1'b1,
    localparam int unsigned AddrW    = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef SYNTHESIS

  // macro choice
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : (Depth <= 256) ? 256 : 2048;
  localparam int unsigned MacroWidth =
      (Depth <= 64) ? 256 : (Depth > 256) ? 39 : (Width <= 32) ? 32 : (Width <= 64) ? 64 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadW = Cols * MacroWidth;

  logic [MacroAddrW-1:0] macro_addr;
  logic [RowW-1:0] row;
  logic [RowW-1:0] row_q;
  logic [PadW-1:0] wdata_pad;
  logic [Rows-1:0][PadW-1:0] row_rdata;
  logic read_q;
  logic [Width-1:0] macro_rdata;

  // address split
  if (Rows > 1) begin : g_row_sel
    assign macro_addr = addr_i[MacroAddrW-1:0];
    assign row = RowW'(addr_i[AddrW-1:MacroAddrW]);
  end else begin : g_one_row
    assign macro_addr = MacroAddrW'(addr_i);
    assign row = '0;
  end

  assign wdata_pad = PadW'(wdata_i);

  // macro array
  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic ce;
    assign ce = en_i && (row == RowW'(r));

    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (MacroDepth == 64 && MacroWidth == 256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 256 && MacroWidth == 32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 256 && MacroWidth == 64) begin : g_256x64
        fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 256 && MacroWidth == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 2048 && MacroWidth == 39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_no_macro
        $error("hwk_ram_sp: no macro for %0d x %0d", Depth, Width);
      end
    end
  end

  // read row select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q  <= '0;
      read_q <= 1'b0;
    end else begin
      read_q <= en_i && !we_i;
      if (en_i && !we_i) begin
        row_q <= row;
      end
    end
  end

  // The macros drive rd_out after every enabled cycle, writes included, and x
  // when idle. The last read word is held here so rdata_o behaves like the
  // flop model below, unless the user takes it only in the cycle after a read.
  assign macro_rdata = row_rdata[row_q][Width-1:0];

  if (HoldRead) begin : g_hold
    logic [Width-1:0] hold_q;

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = read_q ? macro_rdata : hold_q;
  end else begin : g_no_hold
    logic unused_read;

    assign unused_read = read_q;
    assign rdata_o = macro_rdata;
  end

`else

  logic [Width-1:0] mem_q   [Depth];
  logic [Width-1:0] rdata_q;
  logic             read_q;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= en_i && !we_i;
    end
  end

  // Without the hold the word is x outside the cycle after a read, as the
  // macro drives it, so a user that takes it later sees a wrong word.
  assign rdata_o = (HoldRead || read_q) ? rdata_q : 'x;

`endif

  `HWK_ASSERT(addr_in_range_a, en_i |-> (32'(addr_i) < Depth), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ctrl_known_a, {en_i, we_i}, clk_i, rst_ni)

endmodule
