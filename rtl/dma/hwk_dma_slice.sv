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

  logic             out_valid_q;
  logic [Width-1:0] out_data_q;
  logic             spare_valid_q;
  logic [Width-1:0] spare_data_q;
  logic             out_load;

  // The port's ready only enables the output register and clears the spare
  // entry. The ready toward the writer is registered, so a beat offered while
  // the port stalls lands in the spare entry.
  assign out_load = out_ready_i || !out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_data_q    <= '0;
      spare_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= spare_valid_q || in_valid_i;
        out_data_q  <= spare_valid_q ? spare_data_q : in_data_i;
      end
      if (out_load) begin
        spare_valid_q <= 1'b0;
      end else if (in_valid_i && !spare_valid_q) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  // spare data is only read while its valid is set
  always_ff @(posedge clk_i) begin
    if (!spare_valid_q) begin
      spare_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = !spare_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  `HWK_ASSERT(out_hold_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o),
              clk_i, rst_ni)
  `HWK_ASSERT(spare_only_on_stall_a, spare_valid_q |-> out_valid_q, clk_i, rst_ni)

endmodule
