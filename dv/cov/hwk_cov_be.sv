module hwk_cov_be
  import hwk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       install_i,
    input install_t   install_data_i,
    input logic       write_i,
    input ctl_write_t write_data_i
);

  // mode in force per channel, from installs and control writes
  logic        known_q[NumChannels];
  chan_mode_e  mode_q [NumChannels];
  generation_t gen_q  [NumChannels];
  channel_t    chan;
  chan_mode_e  last;
  chan_mode_e  mode;
  logic        change;

  assign chan   = write_data_i.chan;
  assign last   = mode_q[chan];
  assign mode   = write_data_i.ctl.mode;
  assign change = write_i && known_q[chan] && (gen_q[chan] == write_data_i.gen) && (last != mode);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumChannels; k++) begin
        known_q[k] <= 1'b0;
        mode_q[k]  <= ModeOff;
        gen_q[k]   <= '0;
      end
    end else begin
      if (write_i) begin
        mode_q[chan] <= mode;
      end
      if (install_i) begin
        known_q[install_data_i.chan] <= 1'b1;
        mode_q[install_data_i.chan]  <= install_data_i.ctl.mode;
        gen_q[install_data_i.chan]   <= install_data_i.gen;
      end
    end
  end

  // mode changes written by the back end
  cm_to_cl_search: cover property (@(posedge clk_i) change && (last == ModeCm) &&
      (mode == ModeClSearch));
  cl_search_to_verify: cover property (@(posedge clk_i) change && (last == ModeClSearch) &&
      (mode == ModeClVerify));
  cl_verify_to_cl: cover property (@(posedge clk_i) change && (last == ModeClVerify) &&
      (mode == ModeCl));
  cl_verify_to_search: cover property (@(posedge clk_i) change && (last == ModeClVerify) &&
      (mode == ModeClSearch));
  cl_search_back_to_cm: cover property (@(posedge clk_i) change &&
      (last inside {ModeClSearch, ModeClVerify}) && (mode == ModeCm));

endmodule

bind hwk_be_top hwk_cov_be u_cov_be (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .install_i     (install_valid_i && install_ready_o),
    .install_data_i(install_i),
    .write_i       (ctl_wr_valid_o && ctl_wr_ready_i),
    .write_data_i  (ctl_wr_o)
);
