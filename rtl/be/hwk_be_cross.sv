module hwk_be_cross #(
    parameter int unsigned Width  = 1,
    parameter int unsigned Stages = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  if (Stages == 0) begin : g_wire
    logic unused_clk;

    assign unused_clk = clk_i ^ rst_ni;
    assign data_o = data_i;
  end else begin : g_stages
    logic [Stages-1:0][Width-1:0] stage_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else begin
        stage_q[0] <= data_i;
        for (int unsigned s = 1; s < Stages; s++) begin
          stage_q[s] <= stage_q[s-1];
        end
      end
    end

    assign data_o = stage_q[Stages-1];
  end

endmodule
