module hwk_cov_sched
  import hwk_pkg::*;
(
    input logic                         clk_i,
    input logic                         decide_i,
    input logic                         accept_i,
    input logic                         late_i,
    input logic                         pending_i,
    input logic          [ChannelW-1:0] chan_i,
    input chan_mode_e                   mode_i,
    input int_len_t                     int_len_i
);

  logic l1;
  logic l2_mode;
  logic ca_length_ok;

  assign l1 = 32'(chan_i) < NumL1Channels;
  assign l2_mode = mode_i inside {ModeCm, ModeClSearch, ModeClVerify, ModeCl};
  assign ca_length_ok = int_len_i inside {5'd1, 5'd2, 5'd4, 5'd5, 5'd10, 5'd20};

  // commit decisions
  commit_accepted: cover property (@(posedge clk_i) decide_i && accept_i);
  commit_late: cover property (@(posedge clk_i) decide_i && !accept_i && late_i);
  commit_pending: cover property (@(posedge clk_i) decide_i && !accept_i && pending_i);
  commit_channel_range: cover property (@(posedge clk_i) decide_i && !accept_i &&
      (32'(chan_i) >= NumChannels));
  commit_ca_on_l2: cover property (@(posedge clk_i) decide_i && !accept_i && !l1 &&
      (mode_i == ModeCa) && (32'(chan_i) < NumChannels));
  commit_l2_mode_on_l1: cover property (@(posedge clk_i) decide_i && !accept_i && l1 && l2_mode);
  commit_ca_length: cover property (@(posedge clk_i) decide_i && !accept_i && l1 &&
      (mode_i == ModeCa) && !ca_length_ok);
  commit_l2_length: cover property (@(posedge clk_i) decide_i && !accept_i && !l1 && l2_mode &&
      (int_len_i != 5'd1));
  commit_mode_code: cover property (@(posedge clk_i) decide_i && !accept_i && (mode_i > ModeCl));

endmodule

bind hwk_sched_start hwk_cov_sched u_cov_sched (
    .clk_i    (clk_i),
    .decide_i (commit_state_q == CommitDecide),
    .accept_i (commit_accept),
    .late_i   (started_i && (late_hi_lt_q || (late_hi_eq_q && late_lo_le_q))),
    .pending_i(pending_q[commit_index]),
    .chan_i   (commit_chan_i),
    .mode_i   (stg_mode_i),
    .int_len_i(stg_int_len_i)
);
