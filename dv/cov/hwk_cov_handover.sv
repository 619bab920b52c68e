module hwk_cov_handover
  import hwk_pkg::*;
  import hwk_lock_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input logic    out_valid_i,
    input ho_out_t out_i
);

  localparam int unsigned L2Base = NumL1Channels;

  logic      out;
  int        index;
  ho_phase_e phase;
  logic      seen_q [NumL2Channels];
  ho_phase_e phase_q[NumL2Channels];
  ho_phase_e last;

  assign out   = out_valid_i && (32'(out_i.chan) >= L2Base);
  assign index = int'(out_i.chan) - int'(L2Base);
  assign phase = out_i.status.phase;
  assign last  = phase_q[index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumL2Channels; k++) begin
        seen_q[k]  <= 1'b0;
        phase_q[k] <= HoIdle;
      end
    end else if (out) begin
      seen_q[index]  <= 1'b1;
      phase_q[index] <= phase;
    end
  end

  // states
  state_idle: cover property (@(posedge clk_i) out && (phase == HoIdle));
  state_search: cover property (@(posedge clk_i) out && (phase == HoSearch));
  state_verify: cover property (@(posedge clk_i) out && (phase == HoVerify));
  state_takeover: cover property (@(posedge clk_i) out && (phase == HoTakeover));
  state_track: cover property (@(posedge clk_i) out && (phase == HoTrack));
  state_failed: cover property (@(posedge clk_i) out && (phase == HoFailed));
  second_pass: cover property (@(posedge clk_i) out && out_i.status.pass);

  // changes
  idle_to_search: cover property (@(posedge clk_i) out && seen_q[index] && (last == HoIdle) &&
      (phase == HoSearch));
  search_to_verify: cover property (@(posedge clk_i) out && (last == HoSearch) &&
      (phase == HoVerify));
  verify_to_takeover: cover property (@(posedge clk_i) out && (last == HoVerify) &&
      (phase == HoTakeover));
  verify_to_search: cover property (@(posedge clk_i) out && (last == HoVerify) &&
      (phase == HoSearch));
  takeover_to_track: cover property (@(posedge clk_i) out && (last == HoTakeover) &&
      (phase == HoTrack));
  to_failed: cover property (@(posedge clk_i) out && (last != HoFailed) && (phase == HoFailed));
  lock_lost: cover property (@(posedge clk_i) out && seen_q[index] &&
      (last inside {HoSearch, HoVerify, HoTakeover}) && (phase == HoIdle));
  half_cycle_step: cover property (@(posedge clk_i) out && out_i.step_valid);

endmodule

bind hwk_lock_handover hwk_cov_handover u_cov_handover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .out_valid_i(out_valid_o),
    .out_i      (out_o)
);
