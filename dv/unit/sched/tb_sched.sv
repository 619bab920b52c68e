module tb_sched;
  import hwk_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned StallCycles = 60_000;
  localparam int unsigned LagHistory = 16;
  localparam int unsigned PrefetchSlack = 12;

  // staged configuration as the host writes it
  class stage_cfg;
    bit [ 2:0] mode;
    bit [ 5:0] prn;
    bit [ 4:0] int_len;
    bit [ 1:0] coef_set;
    bit        aid_en;
    bit        hold;
    bit [11:0] early_spacing;
    bit [11:0] very_early_spacing;
    bit [31:0] carr_rate;
    bit [31:0] carr_frac;
    bit [31:0] carr_int;
    bit [31:0] code_rate;
    bit [31:0] code_frac;
    bit [14:0] code_chip;
    bit [ 6:0] code_period;
    bit [26:0] code_a;
    bit [26:0] code_b;
    bit [26:0] cm_reset;
    bit [26:0] cl_reset;
    bit [55:0] start;

    function stage_cfg copy();
      stage_cfg other = new();
      other.mode = mode;
      other.prn = prn;
      other.int_len = int_len;
      other.coef_set = coef_set;
      other.aid_en = aid_en;
      other.hold = hold;
      other.early_spacing = early_spacing;
      other.very_early_spacing = very_early_spacing;
      other.carr_rate = carr_rate;
      other.carr_frac = carr_frac;
      other.carr_int = carr_int;
      other.code_rate = code_rate;
      other.code_frac = code_frac;
      other.code_chip = code_chip;
      other.code_period = code_period;
      other.code_a = code_a;
      other.code_b = code_b;
      other.cm_reset = cm_reset;
      other.cl_reset = cl_reset;
      other.start = start;
      return other;
    endfunction

    // legal values for a channel of the given band
    function void randomize_for(bit l2);
      int unsigned pick;
      bit [4:0] ca_lengths[6] = '{5'd1, 5'd2, 5'd4, 5'd5, 5'd10, 5'd20};
      pick = $urandom_range(0, 9);
      if (pick == 0) begin
        mode = 3'd0;
      end else if (!l2) begin
        mode = 3'd1;
      end else begin
        mode = 3'($urandom_range(2, 5));
      end
      prn = 6'($urandom_range(1, 37));
      int_len = l2 ? 5'd1 : ca_lengths[$urandom_range(0, 5)];
      coef_set = 2'($urandom);
      aid_en = 1'($urandom);
      hold = 1'($urandom);
      early_spacing = 12'($urandom_range(0, 2048));
      very_early_spacing = 12'($urandom_range(0, 2048));
      carr_rate = $urandom;
      carr_frac = $urandom;
      carr_int = $urandom;
      code_rate = $urandom_range(32'h0800_0000, 32'h2000_0000);
      code_frac = $urandom;
      code_chip = 15'($urandom_range(0, 20459));
      code_period = 7'($urandom_range(0, 74));
      code_a = 27'($urandom);
      code_b = 27'($urandom);
      cm_reset = 27'($urandom);
      cl_reset = 27'($urandom);
    endfunction

    // install images written from the context descriptions
    function ctl_ctx_t ctl_image(generation_t gen, bit l2);
      ctl_ctx_t ctl = '0;
      ctl.hold = hold;
      ctl.gen = gen;
      ctl.mode = chan_mode_e'(mode);
      ctl.prn = prn;
      ctl.coef_set = coef_set;
      ctl.early_spacing = early_spacing;
      ctl.very_early_spacing = very_early_spacing;
      ctl.cur.carr_rate = carr_rate;
      ctl.cur.code_rate = code_rate;
      ctl.cur.aid_en = aid_en & l2;
      ctl.cur.int_len = int_len;
      ctl.cm_reset = cm_reset;
      ctl.cl_reset = cl_reset;
      return ctl;
    endfunction

    function dyn_ctx_t dyn_image();
      dyn_ctx_t dyn = '0;
      dyn.fresh = 1'b1;
      dyn.nco.carr_int = carr_int;
      dyn.nco.carr_frac = carr_frac;
      dyn.nco.code_period = code_period;
      dyn.nco.code_chip = code_chip;
      dyn.nco.code_frac = code_frac;
      dyn.code_gen[26:0] = code_a;
      dyn.code_gen[53:27] = code_b;
      return dyn;
    endfunction

    function logic [31:0] mode_word();
      return {2'b0, hold, aid_en, 2'b0, coef_set, 3'b0, int_len, 2'b0, prn, 5'b0, mode};
    endfunction
  endclass

  // reference model of the channel table and context store
  class sched_model;
    bit       [7:0] gen     [NumChannels];
    bit       [2:0] mode    [NumChannels];
    bit             halted  [NumChannels];
    bit             known   [NumChannels];
    bit             pending [NumChannels];
    stage_cfg       pend_cfg[NumChannels];
    ctl_ctx_t       exp_ctl [NumChannels];
    dyn_ctx_t       exp_dyn [NumChannels];

    function new();
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < NumChannels; c++) begin
        gen[c] = '0;
        mode[c] = '0;
        halted[c] = 1'b0;
        known[c] = 1'b0;
        pending[c] = 1'b0;
        pend_cfg[c] = null;
        exp_ctl[c] = '0;
        exp_dyn[c] = '0;
      end
    endfunction

    function bit active(int c);
      return mode[c] != 0 && !halted[c];
    endfunction

    function bit static_refusal(int unsigned chan, stage_cfg cfg);
      bit l2;
      if (chan >= NumChannels) return 1'b1;
      l2 = chan >= NumL1Channels;
      case (cfg.mode)
        3'd0: return 1'b0;
        3'd1: return l2 || !(cfg.int_len inside {5'd1, 5'd2, 5'd4, 5'd5, 5'd10, 5'd20});
        3'd2, 3'd3, 3'd4, 3'd5: return !l2 || cfg.int_len != 5'd1;
        default: return 1'b1;
      endcase
    endfunction
  endclass

  // one dump seen by the back end
  typedef struct {
    int unsigned chan;
    bit [7:0]    gen;
    block_t      block;
    longint      accepted;
    longint      released;
  } dump_rec_t;

  // clock, reset and plusargs
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int unsigned seed = 1;
  string test_name = "random";
  int unsigned target_rounds = 400;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design ports
  sample_index_t                   sample_index;
  logic                            epoch_next_valid;
  sample_index_t                   epoch_next;
  logic                            epoch_take;
  logic                            snap_next_valid;
  sample_index_t                   snap_next;
  logic                            snap_take;
  logic                            visit_valid;
  logic                            visit_ready;
  visit_t                          visit;
  logic                            wb_valid;
  logic                            wb_ready;
  writeback_t                      wb;
  logic                            ctl_rd_valid;
  logic                            ctl_rd_ready;
  channel_t                        ctl_rd_chan;
  logic                            ctl_rd_rsp_valid;
  ctl_ctx_t                        ctl_rd_rsp;
  logic                            ctl_wr_valid;
  logic                            ctl_wr_ready;
  ctl_write_t                      ctl_wr;
  logic                            release_valid;
  channel_t                        release_chan;
  logic                            be_idle;
  logic                            install_valid;
  logic                            install_ready;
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
  reg_req_t                        reg_req;
  reg_rsp_t                        reg_rsp;

  hwk_sched_top u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .sample_index_i      (sample_index),
      .epoch_next_valid_i  (epoch_next_valid),
      .epoch_next_i        (epoch_next),
      .epoch_take_o        (epoch_take),
      .snap_next_valid_i   (snap_next_valid),
      .snap_next_i         (snap_next),
      .snap_take_o         (snap_take),
      .visit_valid_o       (visit_valid),
      .visit_ready_i       (visit_ready),
      .visit_o             (visit),
      .wb_valid_i          (wb_valid),
      .wb_ready_o          (wb_ready),
      .wb_i                (wb),
      .ctl_rd_valid_i      (ctl_rd_valid),
      .ctl_rd_ready_o      (ctl_rd_ready),
      .ctl_rd_chan_i       (ctl_rd_chan),
      .ctl_rd_rsp_valid_o  (ctl_rd_rsp_valid),
      .ctl_rd_rsp_o        (ctl_rd_rsp),
      .ctl_wr_valid_i      (ctl_wr_valid),
      .ctl_wr_ready_o      (ctl_wr_ready),
      .ctl_wr_i            (ctl_wr),
      .release_valid_i     (release_valid),
      .release_chan_i      (release_chan),
      .be_idle_i           (be_idle),
      .install_valid_o     (install_valid),
      .install_ready_i     (install_ready),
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
      .reg_req_i           (reg_req),
      .reg_rsp_o           (reg_rsp)
  );

  sched_model  model = new();
  stage_cfg    staged = new();
  dump_rec_t   dumps               [$];

  // statistics
  int unsigned n_visits = 0;
  int unsigned n_markers = 0;
  int unsigned n_installs = 0;
  int unsigned n_handovers = 0;
  int unsigned n_accepted = 0;
  int unsigned n_refused = 0;
  int unsigned n_dumps = 0;
  int unsigned n_early_release = 0;
  int unsigned n_stale_wb = 0;
  int unsigned n_stale_wr = 0;
  int unsigned n_overrun_halts = 0;
  int unsigned n_irq_refused = 0;
  int unsigned n_irq_overrun = 0;
  int unsigned n_resets = 0;
  longint      last_progress = 0;

  function automatic void fail(string reason);
    $display(
        "state: round %0s pf %0s todo %h due %h pf_chan %0d count %0d wbp %h be_idle %0d done %0d commit %0s w %0d r %0d",
        u_dut.round_state_q.name(), u_dut.pf_state_q.name(), u_dut.todo_q, u_dut.due_q,
        u_dut.pf_chan_q, u_dut.count_q[u_dut.pf_chan_q], u_dut.wb_pending_q, be_idle,
        u_dut.block_done, u_dut.u_start.commit_state_q.name(), written_block(), round);
    $display("TEST FAILED %s (cycle %0d, seed %0d)", reason, cycle, seed);
    $fatal(1, "tb_sched: %s", reason);
  endfunction

  // sample index source
  int unsigned        lag_limit = 8;
  bit                 sample_hold = 1'b0;
  logic        [63:0] sample_jump;
  bit                 sample_jump_req = 1'b0;
  block_t             written_history        [LagHistory];

  function automatic block_t written_block();
    return block_of(sample_index);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_index <= '0;
    end else if (sample_jump_req) begin
      sample_index <= sample_jump;
    end else if (!sample_hold && (written_block() - round) < block_t'(lag_limit)) begin
      sample_index <= sample_index + 64'($urandom_range(0, 6));
    end
  end

  always @(posedge clk) begin
    for (int k = LagHistory - 1; k > 0; k--) written_history[k] <= written_history[k-1];
    written_history[0] <= written_block();
  end

  // measurement epochs
  bit             epochs_on = 1'b1;
  logic    [63:0] epoch_period = 64'd700;
  block_t         epoch_block_taken;
  offset_t        epoch_offset_taken;
  bit             epoch_taken_valid = 1'b0;
  bit             marker_seen = 1'b0;

  assign epoch_next_valid = epochs_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_next <= 64'd300 + 64'($urandom_range(0, 255));
      epoch_taken_valid = 1'b0;
    end else if (epoch_take) begin
      if (!epochs_on) fail("epoch taken while none offered");
      if (block_of(epoch_next) != round) begin
        fail($sformatf("epoch in block %0d taken at round %0d", block_of(epoch_next), round));
      end
      if (epoch_taken_valid && !marker_seen) fail("marker missing for the previous epoch round");
      epoch_block_taken = block_of(epoch_next);
      epoch_offset_taken = epoch_next[7:0];
      epoch_taken_valid = 1'b1;
      marker_seen = 1'b0;
      epoch_next <= epoch_next + epoch_period + 64'($urandom_range(0, 600));
    end
  end

  // snapshot starts, offered like epochs but on their own schedule
  bit          snaps_on = 1'b1;
  block_t      snap_block_taken;
  offset_t     snap_offset_taken;
  bit          snap_taken_valid = 1'b0;
  int unsigned n_snaps = 0;
  int unsigned n_snap_visits = 0;

  assign snap_next_valid = snaps_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_next <= 64'd500 + 64'($urandom_range(0, 1500));
      snap_taken_valid = 1'b0;
    end else if (snap_take) begin
      if (!snaps_on) fail("snapshot taken while none offered");
      if (block_of(snap_next) != round) begin
        fail($sformatf("snapshot in block %0d taken at round %0d", block_of(snap_next), round));
      end
      snap_block_taken  = block_of(snap_next);
      snap_offset_taken = snap_next[7:0];
      snap_taken_valid  = 1'b1;
      n_snaps++;
      snap_next <= snap_next + 64'($urandom_range(256, 2500));
    end
  end

  // round monitor
  block_t        last_round = '0;
  bit            round_checked = 1'b1;
  channel_mask_t visited_now = '0;
  bit            chaos = 1'b0;

  function automatic void check_round_set();
    channel_mask_t expected = '0;
    if (round_checked) return;
    round_checked = 1'b1;
    for (int c = 0; c < NumChannels; c++) expected[c] = model.active(c);
    if (!chaos && expected != visited_now) begin
      fail($sformatf("round %0d visited %h, expected %h", last_round, visited_now, expected));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && round != last_round) begin
      if (round != last_round + 1)
        fail($sformatf("round jumped from %0d to %0d", last_round, round));
      check_round_set();
      for (int c = 0; c < NumChannels; c++) begin
        if (model.pending[c] && model.pend_cfg[c].start <= round) begin
          fail($sformatf("round %0d started before the install of channel %0d", round, c));
        end
      end
      if (epochs_on && block_of(epoch_next) < round) fail("epoch block passed without a take");
      if (snaps_on && block_of(snap_next) < round) fail("snapshot block passed without a take");
      if (install_busy) fail("round started while the back end handles an install");
      last_round <= round;
      visited_now   = '0;
      round_checked = 1'b0;
      last_progress = cycle;
    end
  end

  // correlator model
  visit_t queued;
  bit     have_queued;
  visit_t running;
  bit     is_running;
  bit     injecting;
  int     run_left;
  int     dump_at;
  bit     will_dump;
  int     dump_index;
  int     unhandled = 0;
  int     scan_from = 0;
  longint valid_rise;
  block_t rise_written;
  bit     visit_valid_d;
  block_t last_block;
  int     last_chan;
  int     ready_bias = 80;

  function automatic void check_visit(visit_t v);
    int unsigned c = v.chan;
    if (v.block != round) fail($sformatf("visit block %0d during round %0d", v.block, round));
    if (v.marker) begin
      n_markers++;
      if (!epoch_taken_valid || epoch_block_taken != v.block)
        fail("marker in a round without epoch");
      if (marker_seen) fail("second marker in one round");
      if (v.snap_valid) fail("snapshot tag on a marker");
      if (!v.epoch_valid || v.epoch_offset != epoch_offset_taken) fail("marker epoch tag wrong");
      marker_seen = 1'b1;
      return;
    end
    n_visits++;
    if (c >= NumChannels) fail("visit of channel out of range");
    if (marker_seen && epoch_block_taken == v.block) fail("visit after the marker of its round");
    if (v.block == last_block && int'(c) <= last_chan) begin
      fail($sformatf("channel %0d visited after channel %0d in round %0d", c, last_chan, v.block));
    end
    last_block = v.block;
    last_chan  = int'(c);
    if (visited_now[c]) fail($sformatf("channel %0d visited twice in round %0d", c, v.block));
    visited_now[c] = 1'b1;
    if (!model.active(c)) fail($sformatf("channel %0d visited while not active", c));
    if (model.pending[c] && model.pend_cfg[c].start <= v.block) begin
      fail($sformatf("channel %0d visited at block %0d on the old configuration", c, v.block));
    end
    if (v.ctl.gen != model.gen[c]) fail($sformatf("channel %0d visit generation", c));
    if (v.ctl != model.exp_ctl[c]) fail($sformatf("channel %0d control context mismatch", c));
    if (v.dyn != model.exp_dyn[c]) fail($sformatf("channel %0d dynamic context mismatch", c));
    if (epoch_taken_valid && epoch_block_taken == v.block) begin
      if (!v.epoch_valid || v.epoch_offset != epoch_offset_taken) fail("visit epoch tag missing");
    end else if (v.epoch_valid) begin
      fail("visit epoch tag without epoch");
    end
    if (snap_taken_valid && snap_block_taken == v.block && c < NumL1Channels) begin
      if (!v.snap_valid || v.snap_offset != snap_offset_taken) fail("visit snapshot tag missing");
      n_snap_visits++;
    end else if (v.snap_valid) begin
      fail("visit snapshot tag without snapshot or on an l2 channel");
    end
    if (rise_written > v.block + block_t'(RingMarginBlocks)) begin
      fail($sformatf(
           "channel %0d visited at block %0d with the ring at %0d", c, v.block, rise_written));
    end
    for (int k = scan_from; k < dumps.size(); k++) begin
      if ((dumps[k].chan == c || (c >= NumL1Channels && dumps[k].chan == c - NumL1Channels)) &&
          dumps[k].accepted >= 0 && dumps[k].accepted + PrefetchSlack < valid_rise &&
          (dumps[k].released < 0 || dumps[k].released > valid_rise)) begin
        fail($sformatf(
             "channel %0d prefetched with a dump of channel %0d in the back end", c, dumps[k].chan
             ));
      end
    end
  endfunction

  function automatic writeback_t make_writeback(visit_t v);
    writeback_t result;
    result.chan = v.chan;
    result.gen = v.ctl.gen;
    result.block = v.block;
    result.dumped = will_dump;
    result.dyn = v.dyn;
    result.dyn.fresh = 1'b0;
    result.dyn.nco.carr_int = v.dyn.nco.carr_int + 1;
    result.dyn.code_gen[63:32] = $urandom;
    result.dyn.acc[ArmPrompt][SlotCm].i = $urandom;
    result.dyn.acc[ArmEarly][SlotCl].q = $urandom;
    return result;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_ready <= 1'b0;
      wb_valid <= 1'b0;
      have_queued = 1'b0;
      is_running  = 1'b0;
      injecting   = 1'b0;
      visit_valid_d <= 1'b0;
      last_block = '1;
      last_chan  = -1;
    end else begin
      visit_valid_d <= visit_valid;
      if (visit_valid && !visit_valid_d) begin
        valid_rise   = cycle;
        rise_written = written_history[LagHistory-1];
      end

      if (visit_valid && visit_ready) begin
        check_visit(visit);
        last_progress = cycle;
        if (!visit.marker) begin
          queued = visit;
          have_queued = 1'b1;
        end
      end

      if (wb_valid && wb_ready) begin
        wb_valid <= 1'b0;
        is_running = 1'b0;
        injecting  = 1'b0;
        if (wb.gen == model.gen[wb.chan]) begin
          model.exp_dyn[wb.chan] = wb.dyn;
        end else begin
          n_stale_wb++;
        end
        if (wb.dumped) dumps[dump_index].accepted = cycle;
      end else if (!is_running && have_queued) begin
        // start the queued visit once the engine is free
        running = queued;
        have_queued = 1'b0;
        is_running = 1'b1;
        run_left = $urandom_range(8, 60);
        will_dump = ($urandom_range(0, 99) < 35);
        dump_at = $urandom_range(1, 7);
      end else if (is_running && !wb_valid) begin
        run_left--;
        if (will_dump && run_left == dump_at) begin
          dump_rec_t rec;
          rec.chan = running.chan;
          rec.gen = running.ctl.gen;
          rec.block = running.block;
          rec.accepted = -1;
          rec.released = -1;
          dumps.push_back(rec);
          dump_index = dumps.size() - 1;
          unhandled++;
          n_dumps++;
        end
        if (run_left == 0) begin
          wb <= make_writeback(running);
          wb_valid <= 1'b1;
        end
      end else if (!is_running && !wb_valid && $urandom_range(0, 999) == 0) begin
        // stale write-back of a channel that is not in flight
        int unsigned c = $urandom_range(0, NumChannels - 1);
        if (model.known[c] && !model.pending[c]) begin
          wb.chan <= channel_t'(c);
          wb.gen <= model.gen[c] - 8'd1;
          wb.block <= round;
          wb.dumped <= 1'b0;
          wb.dyn <= {32{$urandom}};
          wb_valid <= 1'b1;
          is_running = 1'b1;
          injecting  = 1'b1;
        end
      end

      visit_ready <= !have_queued && ($urandom_range(0, 99) < ready_bias);
    end
  end

  // back-end model
  typedef enum int {
    BeIdle,
    BeDelay,
    BeRead,
    BeWrite,
    BeAidRead,
    BeAidWrite,
    BeRelease,
    BeInstDelay,
    BeInstOffer,
    BeInstRead,
    BeInstWrite,
    BeInstTail,
    BeStaleWrite
  } be_state_e;

  be_state_e be_state;
  int        be_delay;
  int        be_entry;
  int        be_aid_chan;
  int        be_handled = 0;

  assign be_idle = (be_state == BeIdle) && (unhandled == 0);

  function automatic ctl_ctx_t update_of(ctl_ctx_t ctl, block_t block);
    ctl_ctx_t result = ctl;
    result.cur.carr_rate = $urandom;
    result.pend_valid = 1'b1;
    result.pend_block = block_tag_t'(block + 1);
    result.pend.code_rate = $urandom;
    return result;
  endfunction

  task automatic issue_write(int unsigned chan, bit [7:0] gen, ctl_ctx_t ctl);
    ctl_wr.chan  <= channel_t'(chan);
    ctl_wr.gen   <= gen;
    ctl_wr.ctl   <= ctl;
    ctl_wr_valid <= 1'b1;
  endtask

  task automatic issue_read(int unsigned chan);
    ctl_rd_chan  <= channel_t'(chan);
    ctl_rd_valid <= 1'b1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_state <= BeIdle;
      ctl_rd_valid <= 1'b0;
      ctl_wr_valid <= 1'b0;
      release_valid <= 1'b0;
      install_ready <= 1'b0;
    end else begin
      release_valid <= 1'b0;
      install_ready <= 1'b0;

      if (ctl_wr_valid && ctl_wr_ready) begin
        ctl_wr_valid <= 1'b0;
        if (ctl_wr.gen == model.gen[ctl_wr.chan]) begin
          model.exp_ctl[ctl_wr.chan] = ctl_wr.ctl;
        end else begin
          n_stale_wr++;
        end
      end
      if (ctl_rd_valid && ctl_rd_ready) ctl_rd_valid <= 1'b0;
      if (ctl_rd_rsp_valid && ctl_rd_rsp != model.exp_ctl[ctl_rd_chan]) begin
        fail($sformatf("back-end read of channel %0d returned a stale context", ctl_rd_chan));
      end

      case (be_state)
        BeIdle: begin
          if (unhandled > 0) begin
            be_entry = be_handled;
            be_handled++;
            unhandled--;
            be_delay = $urandom_range(0, 30);
            be_state <= BeDelay;
          end else if (install_valid) begin
            be_delay = $urandom_range(0, 12);
            be_state <= BeInstDelay;
          end else if ($urandom_range(0, 1999) == 0) begin
            int unsigned c = $urandom_range(0, NumChannels - 1);
            if (model.known[c]) begin
              issue_write(c, model.gen[c] + 8'd1, {16{$urandom}});
              be_state <= BeStaleWrite;
            end
          end
        end
        BeStaleWrite: if (ctl_wr_valid && ctl_wr_ready) be_state <= BeIdle;
        BeDelay: begin
          if (be_delay == 0) begin
            if (dumps[be_entry].gen != model.gen[dumps[be_entry].chan]) begin
              fail($sformatf("dump of channel %0d outlived its generation", dumps[be_entry].chan));
            end
            issue_read(dumps[be_entry].chan);
            be_state <= BeRead;
          end
          be_delay--;
        end
        BeRead: begin
          if (ctl_rd_rsp_valid) begin
            issue_write(dumps[be_entry].chan, dumps[be_entry].gen, update_of(
                        ctl_rd_rsp, dumps[be_entry].block));
            be_state <= BeWrite;
          end
        end
        BeWrite: begin
          if (ctl_wr_valid && ctl_wr_ready) begin
            if (dumps[be_entry].chan < NumL1Channels &&
                model.known[dumps[be_entry].chan+NumL1Channels]) begin
              be_aid_chan = dumps[be_entry].chan + NumL1Channels;
              issue_read(be_aid_chan);
              be_state <= BeAidRead;
            end else begin
              be_delay = $urandom_range(0, 20);
              be_state <= BeRelease;
            end
          end
        end
        BeAidRead: begin
          if (ctl_rd_rsp_valid) begin
            issue_write(be_aid_chan, model.gen[be_aid_chan], update_of(
                        ctl_rd_rsp, dumps[be_entry].block));
            be_state <= BeAidWrite;
          end
        end
        BeAidWrite: begin
          if (ctl_wr_valid && ctl_wr_ready) begin
            be_delay = $urandom_range(0, 20);
            be_state <= BeRelease;
          end
        end
        BeRelease: begin
          if (be_delay == 0) begin
            release_valid <= 1'b1;
            release_chan  <= channel_t'(dumps[be_entry].chan);
            dumps[be_entry].released = cycle;
            if (dumps[be_entry].accepted < 0) n_early_release++;
            be_state <= BeIdle;
          end
          be_delay--;
        end
        BeInstDelay: begin
          if (be_delay == 0) begin
            install_ready <= 1'b1;
            be_state <= BeInstOffer;
          end
          be_delay--;
        end
        BeInstOffer: begin
          check_install();
          be_delay = $urandom_range(0, 6);
          if (install.chan < NumL1Channels && model.known[install.chan+NumL1Channels]) begin
            be_aid_chan = install.chan + NumL1Channels;
            issue_read(be_aid_chan);
            be_state <= BeInstRead;
          end else begin
            be_state <= BeInstTail;
          end
        end
        BeInstRead: begin
          if (ctl_rd_rsp_valid) begin
            issue_write(be_aid_chan, model.gen[be_aid_chan], update_of(ctl_rd_rsp, round));
            be_state <= BeInstWrite;
          end
        end
        BeInstWrite: if (ctl_wr_valid && ctl_wr_ready) be_state <= BeInstTail;
        BeInstTail: begin
          if (be_delay <= 0) be_state <= BeIdle;
          be_delay--;
        end
        default: be_state <= BeIdle;
      endcase

      while (scan_from < be_handled && dumps[scan_from].released >= 0 &&
             dumps[scan_from].accepted >= 0 && cycle - dumps[scan_from].released > 200) begin
        scan_from++;
      end
    end
  end

  function automatic void check_install();
    int unsigned c = install.chan;
    stage_cfg    cfg;
    if (c >= NumChannels || !model.pending[c]) fail("install of a channel with nothing pending");
    cfg = model.pend_cfg[c];
    if (install.block != block_tag_t'(cfg.start)) fail("install block tag");
    if (round != cfg.start - 1)
      fail($sformatf("install for block %0d at round %0d", cfg.start, round));
    if (install.gen != model.gen[c] + 8'd1) fail("install generation");
    if (install.ctl != cfg.ctl_image(model.gen[c] + 8'd1, c >= NumL1Channels)) begin
      fail($sformatf("install control image of channel %0d", c));
    end
    if ((is_running && !injecting) || have_queued || visit_valid)
      fail("install with a visit in flight");
    foreach (dumps[k]) if (dumps[k].released < 0) fail("install with a dump in the back end");
    check_round_set();
    if (model.mode[c] != 0 && !model.halted[c]) n_handovers++;
    model.gen[c] = model.gen[c] + 8'd1;
    model.mode[c] = cfg.mode;
    model.halted[c] = 1'b0;
    model.known[c] = 1'b1;
    model.pending[c] = 1'b0;
    model.exp_ctl[c] = cfg.ctl_image(model.gen[c], c >= NumL1Channels);
    model.exp_dyn[c] = cfg.dyn_image();
    n_installs++;
  endfunction

  // an install clears the pending flag a few cycles before the back end reports it
  longint install_seen[NumChannels];

  always @(posedge clk) begin
    if (install_valid && install.chan < NumChannels) install_seen[install.chan] = cycle;
  end

  // installs wait for an idle back end, before the offer and again before the next round
  bit install_valid_d = 1'b0;
  bit install_busy = 1'b0;

  always @(posedge clk) begin
    install_valid_d <= install_valid;
    if (rst_n && install_valid && !install_valid_d) begin
      if (unhandled != 0 || !(be_state inside {BeIdle, BeInstDelay, BeStaleWrite})) begin
        fail("install offered while the back end is busy");
      end
    end
    if (install_valid && install_ready) install_busy = 1'b1;
    if (install_busy && be_state == BeIdle && !install_valid) install_busy = 1'b0;
    if (!rst_n) install_busy = 1'b0;
  end

  // overrun and interrupt monitors
  channel_mask_t overrun_d;
  channel_mask_t expect_halt = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      overrun_d <= '0;
    end else begin
      overrun_d <= overrun;
      if (irq_commit_refused) n_irq_refused++;
      if (irq_overrun) n_irq_overrun++;
      for (int c = 0; c < NumChannels; c++) begin
        if (overrun[c] && !overrun_d[c]) begin
          if (!chaos && !expect_halt[c]) fail($sformatf("unexpected overrun of channel %0d", c));
          if (written_block() - round < block_t'(RingMarginBlocks + 1)) begin
            fail($sformatf(
                 "channel %0d halted with the ring %0d blocks ahead", c, written_block() - round));
          end
          model.halted[c] = 1'b1;
          n_overrun_halts++;
        end
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) fail("watchdog");
    if (rst_n && cycle - last_progress > StallCycles) fail("no round progress");
  end

  // register access
  task automatic reg_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    reg_req.valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr  <= addr;
    reg_req.wdata <= wdata;
    reg_req.wstrb <= 4'hF;
    @(posedge clk);
    reg_req.valid <= 1'b0;
    forever begin
      @(posedge clk);
      if (reg_rsp.ready) break;
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] wdata, bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit          error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error != expect_error) fail($sformatf("write of 0x%04h: error %0d", addr, error));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] rdata,
                          input bit expect_error = 1'b0);
    bit error;
    reg_access(1'b0, addr, '0, rdata, error);
    if (error != expect_error) fail($sformatf("read of 0x%04h: error %0d", addr, error));
  endtask

  task automatic expect_read(logic [15:0] addr, logic [31:0] value);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if (rdata !== value)
      fail($sformatf("read of 0x%04h gave 0x%08h, expected 0x%08h", addr, rdata, value));
  endtask

  task automatic write_staging(stage_cfg cfg);
    reg_write(16'h0100, cfg.mode_word());
    reg_write(16'h0104, {4'b0, cfg.very_early_spacing, 4'b0, cfg.early_spacing});
    reg_write(16'h0108, cfg.start[31:0]);
    reg_write(16'h010C, {8'b0, cfg.start[55:32]});
    reg_write(16'h0110, cfg.carr_rate);
    reg_write(16'h0114, cfg.carr_frac);
    reg_write(16'h0118, cfg.carr_int);
    reg_write(16'h011C, cfg.code_rate);
    reg_write(16'h0120, cfg.code_frac);
    reg_write(16'h0124, {9'b0, cfg.code_period, 1'b0, cfg.code_chip});
    reg_write(16'h0128, {5'b0, cfg.code_a});
    reg_write(16'h012C, {5'b0, cfg.code_b});
    reg_write(16'h0130, {5'b0, cfg.cm_reset});
    reg_write(16'h0134, {5'b0, cfg.cl_reset});
    staged = cfg.copy();
  endtask

  // one commit, checked against the model
  task automatic commit(int unsigned chan, output bit accepted);
    logic   [31:0] rdata;
    bit            error;
    block_t        round_before = round;
    bit            pending_before;
    bit            late_before;
    bit            late_after;
    bit            pending_after;
    bit            statically_refused;
    longint        issued = cycle;
    pending_before = (chan < NumChannels) ? model.pending[chan] : 1'b0;
    statically_refused = model.static_refusal(chan, staged);
    late_before = staged.start <= round_before;
    reg_access(1'b1, 16'h0140, 32'(chan), rdata, error);
    late_after = staged.start <= round;
    pending_after = (chan < NumChannels) ? model.pending[chan] : 1'b0;
    if (chan < NumChannels && install_seen[chan] + 2 >= issued) pending_after = !pending_before;
    accepted = !error;
    if (statically_refused && accepted) fail($sformatf("commit to channel %0d accepted", chan));
    if (!statically_refused && late_before == late_after && pending_before == pending_after &&
        accepted == (late_before || pending_before)) begin
      fail($sformatf(
           "commit to channel %0d for block %0d at round %0d: error %0d",
           chan,
           staged.start,
           round_before,
           error
           ));
    end
    if (accepted) begin
      while (model.pending[chan]) @(posedge clk);
      model.pending[chan]  = 1'b1;
      model.pend_cfg[chan] = staged.copy();
      n_accepted++;
    end else begin
      n_refused++;
    end
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_dut(int unsigned cycles);
    rst_n <= 1'b0;
    @(posedge clk);
    model.reset();
    dumps.delete();
    scan_from  = 0;
    be_handled = 0;
    unhandled  = 0;
    idle(cycles);
    expect_halt = '0;
    last_round = '0;
    round_checked = 1'b1;
    visited_now = '0;
    marker_seen = 1'b0;
    rst_n <= 1'b1;
    // the unit leaves reset one cycle after its port, and its neighbours wait for that cycle
    @(posedge clk);
    last_progress = cycle;
    n_resets++;
  endtask

  // register checks that need no traffic
  task automatic check_registers();
    logic [31:0] rdata;
    expect_read(16'h0150, 32'o445112474);
    reg_write(16'h0150, 32'h0123_4567);
    if (lfsr_poly != 27'h123_4567) fail("LFSR_POLY output");
    reg_write(16'h0150, 32'o445112474);
    for (int r = 0; r < LfsrW; r++) reg_write(16'h0180 + 16'(4 * r), 32'(r * 77 + 5));
    for (int r = 0; r < LfsrW; r++) begin
      expect_read(16'h0180 + 16'(4 * r), 32'(r * 77 + 5));
      if (jump_rows[r] != 27'(r * 77 + 5)) fail("jump row output");
    end
    reg_write(16'h0154, 32'hFFFF_F123);
    if (l1_if_rate != 32'hFFFF_F123) fail("L1_IF_RATE output");
    expect_read(16'h0154, 32'hFFFF_F123);

    // out-of-range staging values are refused and leave the register alone
    reg_write(16'h0100, 32'h0000_0501);
    reg_write(16'h0100, 32'h0000_0506, 1'b1);
    reg_write(16'h0100, 32'h0000_0001, 1'b1);
    reg_write(16'h0100, 32'h0000_2601, 1'b1);
    expect_read(16'h0100, 32'h0000_0501);
    reg_write(16'h0104, 32'h0800_0800);
    reg_write(16'h0104, 32'h0801_0000, 1'b1);
    reg_write(16'h0104, 32'h0000_0801, 1'b1);
    expect_read(16'h0104, 32'h0800_0800);
    reg_write(16'h011C, 32'h1000_0000);
    reg_write(16'h011C, 32'h07FF_FFFF, 1'b1);
    reg_write(16'h011C, 32'h2000_0001, 1'b1);
    expect_read(16'h011C, 32'h1000_0000);
    reg_write(16'h0124, 32'h004A_4FEB);
    reg_write(16'h0124, 32'h004B_0000, 1'b1);
    reg_write(16'h0124, 32'h0000_4FEC, 1'b1);
    expect_read(16'h0124, 32'h004A_4FEB);
    reg_write(16'h0108, 32'hDEAD_BEEF);
    reg_write(16'h010C, 32'h0100_0000, 1'b1);
    expect_read(16'h0108, 32'h0000_0000);
    reg_write(16'h010C, 32'h00FF_FFFF);
    expect_read(16'h0108, 32'hDEAD_BEEF);
    expect_read(16'h010C, 32'h00FF_FFFF);
    reg_write(16'h010C, 32'h0000_0000);
    reg_write(16'h0108, 32'h0000_0000);
    reg_write(16'h010C, 32'h0000_0000);

    // holes and read-only space
    reg_read(16'h0138, rdata, 1'b1);
    if (rdata != 0) fail("hole read data");
    reg_write(16'h0138, 32'h1, 1'b1);
    reg_read(16'h02A0, rdata, 1'b1);
    reg_read(16'h01EC, rdata, 1'b1);
    reg_read(16'h0300, rdata, 1'b1);
    expect_read(16'h0200, 32'h0);
    expect_read(16'h0160, 32'h0);
    expect_read(16'h0164, 32'h0);
  endtask

  task automatic check_status();
    for (int c = 0; c < NumChannels; c++) begin
      expect_read(16'h0200 + 16'(4 * c), {
                  16'b0, model.gen[c], 3'b0, model.pending[c], model.halted[c], model.mode[c]});
    end
  endtask

  function automatic block_t random_start(int unsigned spread);
    int unsigned pick = $urandom_range(0, 99);
    if (pick < 8) return round - block_t'($urandom_range(0, 2));
    if (pick < 12) return round + 1;
    return round + block_t'($urandom_range(2, spread));
  endfunction

  task automatic random_commit(int unsigned spread);
    stage_cfg    cfg = new();
    int unsigned chan;
    bit          accepted;
    int unsigned pick = $urandom_range(0, 99);
    chan = $urandom_range(0, NumChannels - 1);
    cfg.randomize_for(chan >= NumL1Channels);
    if (pick < 3) begin
      chan = $urandom_range(NumChannels, 63);
    end else if (pick < 6) begin
      cfg.mode = (chan >= NumL1Channels) ? 3'd1 : 3'($urandom_range(2, 5));
    end else if (pick < 9 && cfg.mode != 0) begin
      cfg.int_len = 5'd3;
    end
    cfg.start = random_start(spread);
    write_staging(cfg);
    commit(chan, accepted);
  endtask

  task automatic wait_installs();
    bit any;
    do begin
      idle(50);
      any = 1'b0;
      for (int c = 0; c < NumChannels; c++) any |= model.pending[c];
    end while (any);
  endtask

  task automatic wait_caught_up(string what);
    longint limit = cycle + 400_000;
    // the round must also be finished, or a jump can catch its last channels still to visit
    while (written_block() != round + 1 || !be_idle || visit_valid || is_running ||
           u_dut.round_state_q.name() != "RoundWait") begin
      if (cycle > limit) fail($sformatf("rounds did not catch up %s", what));
      idle(100);
    end
    idle(200);
  endtask

  task automatic quiesce();
    wait_installs();
    sample_hold = 1'b1;
    wait_caught_up("at the end");
  endtask

  task automatic start_channels(int unsigned count);
    bit accepted;
    for (int k = 0; k < count; k++) begin
      stage_cfg    cfg = new();
      int unsigned chan = $urandom_range(0, NumChannels - 1);
      if (model.pending[chan]) continue;
      cfg.randomize_for(chan >= NumL1Channels);
      if (cfg.mode == 0) cfg.mode = (chan >= NumL1Channels) ? 3'd2 : 3'd1;
      cfg.start = round + block_t'($urandom_range(2, 4));
      write_staging(cfg);
      commit(chan, accepted);
      if (!accepted) fail("initial commit refused");
    end
  endtask

  // jump the sample index while the engine is idle between rounds
  task automatic jump_ahead(int unsigned blocks);
    wait_installs();
    sample_hold = 1'b1;
    wait_caught_up("before the jump");
    for (int c = 0; c < NumChannels; c++) begin
      if (blocks > RingMarginBlocks && model.active(c)) expect_halt[c] = 1'b1;
    end
    sample_jump = 64'(round + 1 + block_t'(blocks)) << 8;
    sample_jump_req = 1'b1;
    @(posedge clk);
    sample_jump_req = 1'b0;
    wait_caught_up("after the jump");
    for (int c = 0; c < NumChannels; c++) begin
      if (overrun[c] != expect_halt[c]) fail($sformatf("overrun flag of channel %0d", c));
    end
    sample_hold = 1'b0;
  endtask

  task automatic clear_overruns();
    reg_write(16'h0160, 32'hFFFF_FFFF);
    reg_write(16'h0164, 32'h0000_00FF);
    expect_read(16'h0160, 32'h0);
    expect_read(16'h0164, 32'h0);
    expect_halt = '0;
  endtask

  task automatic restart_halted();
    bit accepted;
    for (int c = 0; c < NumChannels; c++) begin
      if (model.halted[c] && !model.pending[c]) begin
        stage_cfg cfg = new();
        cfg.randomize_for(c >= NumL1Channels);
        cfg.start = round + 2;
        write_staging(cfg);
        commit(c, accepted);
        if (!accepted) fail("restart commit refused");
      end
    end
  endtask

  task automatic run_random(int unsigned rounds, bit with_reset);
    block_t stop = round + block_t'(rounds);
    int unsigned reset_at = with_reset ? $urandom_range(rounds / 4, rounds / 2) : 0;
    start_channels(12);
    while (round < stop) begin
      int unsigned pick = $urandom_range(0, 99);
      idle($urandom_range(0, 400));
      if (pick < 45) begin
        random_commit(pick < 15 ? 40 : 6);
      end else if (pick < 55) begin
        lag_limit  = $urandom_range(1, 40);
        ready_bias = $urandom_range(20, 100);
      end else if (pick < 60) begin
        logic [31:0] rdata;
        reg_read(16'h0200 + 16'(4 * $urandom_range(0, NumChannels - 1)), rdata);
      end else if (pick < 62) begin
        epoch_period = 64'($urandom_range(256, 3000));
      end
      if (with_reset && round == stop - block_t'(reset_at)) begin
        idle($urandom_range(0, 300));
        reset_dut($urandom_range(1, 5));
        with_reset = 1'b0;
        stop = round + block_t'(rounds / 2);
        check_registers();
        start_channels(10);
      end
    end
  endtask

  initial begin
    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("rounds=%d", target_rounds));
    void'($urandom(seed));
    reg_req = '0;
    wb = '0;
    ctl_wr = '0;
    ctl_rd_chan = '0;
    release_chan = '0;
    sample_jump = '0;
    idle(3);
    rst_n <= 1'b1;
    idle(3);
    check_registers();

    case (test_name)
      "random": run_random(target_rounds, 1'b0);
      "reset":  run_random(target_rounds, 1'b1);
      "overrun": begin
        start_channels(16);
        run_random(30, 1'b0);
        jump_ahead(RingMarginBlocks);
        jump_ahead(RingMarginBlocks + 1);
        if (n_overrun_halts == 0) fail("no channel halted");
        clear_overruns();
        restart_halted();
        run_random(40, 1'b0);

        // a jump in the middle of a round halts whatever is visited after it
        wait_installs();
        sample_hold = 1'b0;
        chaos = 1'b1;
        idle($urandom_range(100, 2000));
        sample_jump = sample_index + 64'(300 * BlockSamples);
        sample_jump_req = 1'b1;
        @(posedge clk);
        sample_jump_req = 1'b0;
        sample_hold = 1'b1;
        wait_caught_up("after the overrun");
        for (int c = 0; c < NumChannels; c++) begin
          if (model.mode[c] != 0 && !model.pending[c] && !model.halted[c]) begin
            fail($sformatf("channel %0d survived the ring overrun", c));
          end
        end
        chaos = 1'b0;
        round_checked = 1'b1;
        clear_overruns();
        sample_hold = 1'b0;
        restart_halted();
        run_random(30, 1'b0);
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    quiesce();
    check_status();
    $display("visits %0d markers %0d installs %0d handovers %0d commits %0d refused %0d", n_visits,
             n_markers, n_installs, n_handovers, n_accepted, n_refused);
    $display(
        "dumps %0d early releases %0d stale write-backs %0d stale writes %0d halts %0d resets %0d",
        n_dumps, n_early_release, n_stale_wb, n_stale_wr, n_overrun_halts, n_resets);
    $display("snapshots %0d snapshot visits %0d", n_snaps, n_snap_visits);
    if (n_irq_refused != n_refused) fail("refused-commit interrupts do not match");
    if (n_irq_overrun != n_overrun_halts) fail("overrun interrupts do not match");
    if (n_installs == 0 || n_handovers == 0 || n_refused == 0 || n_markers == 0 || n_snaps == 0 ||
        n_snap_visits == 0)
      fail("thin coverage");
    $display("TEST PASSED tb_sched %s seed %0d rounds %0d", test_name, seed, round);
    $finish;
  end

endmodule
