module hwk_env_rf
  import hwk_env_pkg::*;
(
  output logic       clk_sample_o,
  output logic [3:0] l1_i_o,
  output logic [3:0] l1_q_o,
  output logic [3:0] l2_i_o,
  output logic [3:0] l2_q_o
);
  hwk_env_sig_gen gen;
  int unsigned    half_period_ps = 30547;

  function automatic void set_ratio(real core_cycles_per_sample);
    half_period_ps = int'(core_cycles_per_sample * real'(CorePeriodPs) / 2.0);
  endfunction

  function automatic void drive_next();
    logic [7:0] l1;
    logic [7:0] l2;
    gen.next_pair(l1, l2);
    {l1_i_o, l1_q_o} = l1;
    {l2_i_o, l2_q_o} = l2;
  endfunction

  // samples change on the falling edge so the core side captures them cleanly
  initial begin
    clk_sample_o = 1'b0;
    {l1_i_o, l1_q_o, l2_i_o, l2_q_o} = '0;
    #1ps;
    forever begin
      drive_next();
      #(half_period_ps * 1ps);
      clk_sample_o = 1'b1;
      #(half_period_ps * 1ps);
      clk_sample_o = 1'b0;
    end
  end
endmodule
