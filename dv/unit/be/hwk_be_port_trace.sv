// bound into hwk_be_top by dv/unit/be/port_trace.sh only
module hwk_be_port_trace #(
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic [Width-1:0] ports_i
);

  int fd;
  longint unsigned cycle;
  logic [Width-1:0] last_q;

  initial begin
    string name;
    if (!$value$plusargs("port_trace=%s", name)) name = "port_trace.txt";
    fd = $fopen(name, "w");
    cycle = 0;
    last_q = '0;
  end

  // one line per cycle in which an output changes
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (ports_i !== last_q) $fdisplay(fd, "%0d %h", cycle, ports_i);
    last_q <= ports_i;
  end

  final $fclose(fd);

endmodule

bind hwk_be_top hwk_be_port_trace #(
    .Width($bits(
        {
          be_ready_o,
          ctl_rd_valid_o,
          ctl_rd_chan_o,
          ctl_wr_valid_o,
          ctl_wr_o,
          release_valid_o,
          release_chan_o,
          be_idle_o,
          install_done_o,
          install_ready_o,
          fields_valid_o,
          fields_o,
          marker_valid_o,
          marker_block_o,
          irq_slip_o,
          reg_rsp_o
        }
    ))
) u_port_trace (
    .clk_i(clk_i),
    .ports_i({
      be_ready_o,
      ctl_rd_valid_o,
      ctl_rd_chan_o,
      ctl_wr_valid_o,
      ctl_wr_o,
      release_valid_o,
      release_chan_o,
      be_idle_o,
      install_done_o,
      install_ready_o,
      fields_valid_o,
      fields_o,
      marker_valid_o,
      marker_block_o,
      irq_slip_o,
      reg_rsp_o
    })
);
