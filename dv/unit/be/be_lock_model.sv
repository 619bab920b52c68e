// behavioural stand-in for the lock unit, used by the back-end smoke bench
module hwk_lock_top
  import hwk_pkg::*;
  import hwk_lock_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clear_valid_i,
    input  channel_t  clear_chan_i,
    input  chan_mode_e clear_mode_i,
    input  logic      clear_hold_i,
    input  lfsr_state_t clear_cl_reset_i,
    input  lfsr_state_t [LfsrW-1:0] jump_row_i,
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  lock_in_t  in_i,
    output logic      out_valid_o,
    output lock_out_t out_o,
    input  logic      ho_valid_i,
    output logic      ho_ready_o,
    input  ho_in_t    ho_i,
    output logic      ho_valid_o,
    output ho_out_t   ho_o,
    input  reg_req_t  reg_req_i,
    output reg_rsp_t  reg_rsp_o
);

  localparam int unsigned Delay = 5;
  localparam int unsigned PllAfter = 3;
  localparam int unsigned AlignAt = 4;
  localparam int unsigned SlipEvery = 7;

  int unsigned dumps[NumChannels];
  lock_out_t pipe[$];
  int unsigned due[$];
  longint unsigned cycle;
  reg_req_t held;
  int unsigned reg_wait;

  assign in_ready_o = rst_ni && ($urandom_range(0, 3) != 0);

  // The handover stand-in answers after a random wait. With +ho_mode it moves an L2 channel
  // from CM to CL search at the third dump after its clear, and makes no other change.
  ho_out_t ho_pipe[$];
  int unsigned ho_due[$];
  int unsigned ho_seen[NumChannels];
  bit ho_mode;

  initial ho_mode = $test$plusargs("ho_mode");

  assign ho_ready_o = rst_ni && ($urandom_range(0, 2) != 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ho_valid_o <= 1'b0;
      ho_o <= '0;
      ho_pipe.delete();
      ho_due.delete();
      foreach (ho_seen[c]) ho_seen[c] = 0;
    end else begin
      if (clear_valid_i) ho_seen[clear_chan_i] = 0;
      if (ho_valid_i && ho_ready_o) begin
        ho_out_t result;
        result = '0;
        result.chan = ho_i.chan;
        ho_seen[ho_i.chan]++;
        if (ho_mode && ho_i.chan >= 20 && ho_i.mode == ModeCm && ho_seen[ho_i.chan] == 3) begin
          result.mode_valid = 1'b1;
          result.mode = ModeClSearch;
        end
        ho_pipe.push_back(result);
        ho_due.push_back(32'(cycle) + $urandom_range(2, 20));
      end
      ho_valid_o <= 1'b0;
      if (ho_due.size() > 0 && ho_due[0] <= 32'(cycle)) begin
        ho_valid_o <= 1'b1;
        ho_o <= ho_pipe.pop_front();
        void'(ho_due.pop_front());
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) dumps[c] <= 0;
      out_valid_o <= 1'b0;
      out_o <= '0;
      cycle <= 0;
      reg_rsp_o <= '0;
      reg_wait <= 0;
      pipe.delete();
      due.delete();
    end else begin
      lock_out_t result;
      cycle <= cycle + 1;
      if (clear_valid_i) dumps[clear_chan_i] <= 0;
      if (in_valid_i && in_ready_o) begin
        int unsigned n;
        n = dumps[in_i.chan] + 1;
        dumps[in_i.chan] <= n;
        result = '0;
        result.chan = in_i.chan;
        result.flags.state = (n > PllAfter) ? LockPll : LockFll;
        result.flags.phase_lock = (n > PllAfter);
        result.flags.code_lock = (n > 1);
        result.flags.slip = (n % SlipEvery) == 0;
        result.cn0 = 16'(32'(in_i.chan) * 256 + n);
        if (in_i.mode == ModeCa && n == AlignAt) begin
          result.align_valid = 1'b1;
          result.period_adj = 7'(3);
          result.int_len = 5'(20);
        end
        pipe.push_back(result);
        due.push_back(32'(cycle) + Delay);
      end
      out_valid_o <= 1'b0;
      if (due.size() > 0 && due[0] <= 32'(cycle)) begin
        out_valid_o <= 1'b1;
        out_o <= pipe.pop_front();
        void'(due.pop_front());
      end
      reg_rsp_o <= '0;
      if (reg_req_i.valid) begin
        held <= reg_req_i;
        reg_wait <= 3;
      end else if (reg_wait > 1) begin
        reg_wait <= reg_wait - 1;
      end else if (reg_wait == 1) begin
        reg_wait <= 0;
        reg_rsp_o.ready <= 1'b1;
        reg_rsp_o.error <= held.addr[7:0] >= 8'h80;
        reg_rsp_o.rdata <= held.write ? 32'h0 : {16'hA5A5, held.addr};
      end
    end
  end

endmodule
