module tb_epoch;
  import hwk_pkg::*;
  import hwk_sched_pkg::*;
  import hwk_meas_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned SweepCycles = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  int unsigned seed = 1;
  int unsigned trials = 200;

  always #1 clk = !clk;

  function automatic void fail(string text);
    $display("TEST FAILED %s (cycle %0d, seed %0d)", text, cycle, seed);
    $fatal(1);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
  end

  // sample index, one sample per cycle
  sample_index_t sample_index = '0;

  always @(posedge clk) begin
    if (rst_n) sample_index <= sample_index + 1'b1;
  end

  // scheduler with no channel running
  logic                            epoch_next_valid;
  sample_index_t                   epoch_next;
  logic                            epoch_take;
  logic                            snap_take;
  logic                            visit_valid;
  visit_t                          visit;
  logic                            wb_ready;
  logic                            ctl_rd_ready;
  logic                            ctl_rd_rsp_valid;
  ctl_ctx_t                        ctl_rd_rsp;
  logic                            ctl_wr_ready;
  logic                            install_valid;
  install_t                        install;
  lfsr_state_t                     lfsr_poly;
  lfsr_state_t   [      LfsrW-1:0] jump_rows;
  carr_rate_t                      l1_if_rate;
  block_t                          round;
  chan_mode_e    [NumChannels-1:0] chan_mode;
  generation_t   [NumChannels-1:0] chan_gen;
  channel_mask_t                   overrun;
  logic                            irq_overrun;
  logic                            irq_commit_refused;
  reg_rsp_t                        sched_rsp;

  hwk_sched_top u_sched (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .sample_index_i      (sample_index),
      .epoch_next_valid_i  (epoch_next_valid),
      .epoch_next_i        (epoch_next),
      .epoch_take_o        (epoch_take),
      .snap_next_valid_i   (1'b0),
      .snap_next_i         ('0),
      .snap_take_o         (snap_take),
      .visit_valid_o       (visit_valid),
      .visit_ready_i       (1'b1),
      .visit_o             (visit),
      .wb_valid_i          (1'b0),
      .wb_ready_o          (wb_ready),
      .wb_i                ('0),
      .ctl_rd_valid_i      (1'b0),
      .ctl_rd_ready_o      (ctl_rd_ready),
      .ctl_rd_chan_i       ('0),
      .ctl_rd_rsp_valid_o  (ctl_rd_rsp_valid),
      .ctl_rd_rsp_o        (ctl_rd_rsp),
      .ctl_wr_valid_i      (1'b0),
      .ctl_wr_ready_o      (ctl_wr_ready),
      .ctl_wr_i            ('0),
      .release_valid_i     (1'b0),
      .release_chan_i      ('0),
      .be_idle_i           (1'b1),
      .install_valid_o     (install_valid),
      .install_ready_i     (1'b1),
      .install_o           (install),
      .lfsr_poly_o         (lfsr_poly),
      .jump_rows_o         (jump_rows),
      .l1_if_rate_o        (l1_if_rate),
      .round_o             (round),
      .chan_mode_o         (chan_mode),
      .chan_gen_o          (chan_gen),
      .overrun_o           (overrun),
      .irq_overrun_o       (irq_overrun),
      .irq_commit_refused_o(irq_commit_refused),
      .reg_req_i           ('0),
      .reg_rsp_o           (sched_rsp)
  );

  // epoch registers
  logic                req_valid = 1'b0;
  logic                req_write = 1'b0;
  logic [RegAddrW-1:0] req_addr = '0;
  logic [        31:0] req_wdata = '0;
  logic                rsp_valid;
  logic                rsp_error;
  logic [        31:0] rsp_rdata;

  hwk_meas_epoch u_epoch (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .req_valid_i       (req_valid),
      .req_write_i       (req_write),
      .req_addr_i        (req_addr),
      .req_wdata_i       (req_wdata),
      .rsp_valid_o       (rsp_valid),
      .rsp_error_o       (rsp_error),
      .rsp_rdata_o       (rsp_rdata),
      .round_i           (round),
      .epoch_take_i      (epoch_take),
      .epoch_next_valid_o(epoch_next_valid),
      .epoch_next_o      (epoch_next)
  );

  task automatic reg_write(logic [RegAddrW-1:0] addr, logic [31:0] data, output bit error,
                           output block_t round_at_answer);
    @(negedge clk);
    req_valid = 1'b1;
    req_write = 1'b1;
    req_addr  = addr;
    req_wdata = data;
    @(negedge clk);
    req_valid = 1'b0;
    while (!rsp_valid) @(negedge clk);
    error = rsp_error;
    round_at_answer = round;
  endtask

  // epochs taken, by block
  block_t last_take_block;
  bit     take_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && epoch_take) begin
      if (block_of(epoch_next) != round) fail("epoch taken outside its block");
      last_take_block = round;
      take_seen = 1'b1;
    end
  end

  // decisions made in the cycle a round starts and in the cycle after, while
  // the epoch unit still holds the old round
  int unsigned race_hits = 0;
  int unsigned race_accepts = 0;
  int unsigned late_accepts = 0;
  bit          advanced = 1'b0;

  always @(posedge clk) begin
    if (rst_n && u_epoch.decide && u_sched.round_advance) begin
      race_hits++;
      if (u_epoch.accept) race_accepts++;
    end
    if (rst_n && u_epoch.decide && advanced && u_epoch.accept) late_accepts++;
    advanced <= rst_n && u_sched.round_advance;
  end

  longint unsigned round_cycle;

  task automatic wait_round_change();
    block_t start = round;
    while (round == start) @(negedge clk);
    round_cycle = cycle;
  endtask

  initial begin
    bit          error;
    block_t      answered;
    block_t      target;
    int unsigned accepted = 0;
    int unsigned refused = 0;

    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("trials=%d", trials));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // the units leave reset one cycle after their port
    @(posedge clk);

    // schedule enabled far ahead
    reg_write(EpochStartLoAddr, 32'h4000_0000, error, answered);
    reg_write(EpochStartHiAddr, 32'h0, error, answered);
    reg_write(EpochCtrlAddr, 32'h1, error, answered);
    if (error) fail("enable refused");

    // a rebase to the next block, with the decision swept across the start of that round
    for (int unsigned n = 0; n < trials; n++) begin
      sample_index_t start;
      wait_round_change();
      target = round + 1'b1;
      start  = (sample_index_t'(target) << OffsetW) + sample_index_t'($urandom_range(0, 255));
      reg_write(EpochStartLoAddr, start[31:0], error, answered);
      if (error) fail("START_LO write refused");
      // with no channel running a round starts every 256 cycles
      while (cycle < round_cycle + BlockSamples - SweepCycles + (n % SweepCycles)) @(negedge clk);
      take_seen = 1'b0;
      reg_write(EpochStartHiAddr, start[63:32], error, answered);
      if (error) begin
        refused++;
        if (answered < target)
          fail($sformatf("rebase to block %0d refused at round %0d", target, answered));
      end else begin
        accepted++;
        while (round <= target && !(take_seen && last_take_block == target)) @(negedge clk);
        if (!(take_seen && last_take_block == target)) begin
          fail($sformatf("accepted epoch of block %0d missed", target));
        end
      end
    end

    $display("rebases accepted %0d refused %0d, decisions on a round start %0d (%0d accepted)",
             accepted, refused, race_hits, race_accepts);
    $display("rebases accepted one cycle after a round start %0d", late_accepts);
    if (accepted == 0 || refused == 0 || race_accepts == 0 || late_accepts == 0) begin
      fail("sweep did not reach the round start");
    end
    $display("TEST PASSED tb_epoch seed %0d", seed);
    $finish;
  end

endmodule
