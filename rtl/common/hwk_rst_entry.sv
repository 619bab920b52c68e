// The synchronized core reset passes through exactly one of these at the entry of every unit or
// cut part, so every unit leaves reset on the same edge and each part's reset tree starts from a
// register of its own.
module hwk_rst_entry (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic rst_q;

  // Every entry register has the same inputs, so without keep a flattened synthesis of several
  // units merges them into one flop that drives all of their reset trees.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_q <= 1'b0;
    end else begin
      rst_q <= 1'b1;
    end
  end

  assign rst_no = rst_q;

endmodule
