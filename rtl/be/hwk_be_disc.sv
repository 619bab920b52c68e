`include "hwk_assert.svh"

module hwk_be_disc
  import hwk_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      in_valid_i,
    input  disc_in_t  in_i,
    output logic      out_valid_o,
    output disc_out_t out_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // entry register
  // The dump is registered at the part's input, because the first discriminator stage has too
  // many levels for the input budget of a part port.
  logic in_valid_q;
  disc_in_t in_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      in_q <= in_i;
    end
  end

  // discriminators, whose outputs leave their own flops
  hwk_disc_top #(
      .TagW(ChannelW)
  ) u_disc (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .valid_i     (in_valid_q),
      .costas_i    (in_q.costas),
      .prompt_i    (in_q.prompt),
      .early_i     (in_q.early),
      .late_i      (in_q.late),
      .prev_valid_i(in_q.prev_valid),
      .prev_i      (in_q.prev),
      .tag_i       (in_q.chan),
      .valid_o     (out_valid_o),
      .phase_err_o (out_o.phase_err),
      .code_err_o  (out_o.code_err),
      .freq_err_o  (out_o.freq_err),
      .tag_o       (out_o.chan)
  );

  `HWK_ASSERT_KNOWN(in_valid_known_a, in_valid_i, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)

endmodule
