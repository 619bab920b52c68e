`include "hwk_assert.svh"

module tb_gate_test;
  import hwk_pkg::*;
  import hwk_env_pkg::*;
  import hwk_env_regs_pkg::*;

  typedef hwk_model_be_pkg::record_words_t record_words_t;

  localparam int unsigned SampleHalfPs = 30547;
  localparam int unsigned EpochPeriod = 163680;
  localparam int unsigned HistWindow = 16;
  localparam int unsigned MarkEdges = 32;
  localparam int unsigned RingSize = 4;
  localparam logic [3:0] HoldCode = 4'h8;
  localparam logic [3:0] MarkCode = 4'h7;
  localparam logic [39:0] RingBase = 40'h20_0010_0000;

  typedef enum int {
    SourceHold,
    SourceMark,
    SourceSignal
  } source_e;

  // clocks and resets
  logic clk_core = 1'b0;
  logic clk_sample = 1'b0;
  logic rst_core_n = 1'b0;
  logic rst_sample_n = 1'b0;
  logic [7:0] pins_l1;
  logic [7:0] pins_l2;
  logic irq;

  always #(CorePeriodPs / 2 * 1ps) clk_core = ~clk_core;

  hwk_env_axil_if axil (
      .clk  (clk_core),
      .rst_n(rst_core_n)
  );

  logic [ 3:0] m_awid;
  logic [39:0] m_awaddr;
  logic [ 7:0] m_awlen;
  logic [ 2:0] m_awsize;
  logic [ 1:0] m_awburst;
  logic [ 3:0] m_awcache;
  logic [ 2:0] m_awprot;
  logic        m_awvalid;
  logic        m_awready;
  logic [63:0] m_wdata;
  logic [ 7:0] m_wstrb;
  logic        m_wlast;
  logic        m_wvalid;
  logic        m_wready;
  logic [ 3:0] m_bid;
  logic [ 1:0] m_bresp;
  logic        m_bvalid;
  logic        m_bready;

  hwk_top dut (
      .clk_core_i      (clk_core),
      .rst_core_ni     (rst_core_n),
      .clk_sample_i    (clk_sample),
      .rst_sample_ni   (rst_sample_n),
      .l1_i_i          (pins_l1[7:4]),
      .l1_q_i          (pins_l1[3:0]),
      .l2_i_i          (pins_l2[7:4]),
      .l2_q_i          (pins_l2[3:0]),
      .s_axil_awaddr_i (axil.awaddr),
      .s_axil_awprot_i (axil.awprot),
      .s_axil_awvalid_i(axil.awvalid),
      .s_axil_awready_o(axil.awready),
      .s_axil_wdata_i  (axil.wdata),
      .s_axil_wstrb_i  (axil.wstrb),
      .s_axil_wvalid_i (axil.wvalid),
      .s_axil_wready_o (axil.wready),
      .s_axil_bresp_o  (axil.bresp),
      .s_axil_bvalid_o (axil.bvalid),
      .s_axil_bready_i (axil.bready),
      .s_axil_araddr_i (axil.araddr),
      .s_axil_arprot_i (axil.arprot),
      .s_axil_arvalid_i(axil.arvalid),
      .s_axil_arready_o(axil.arready),
      .s_axil_rdata_o  (axil.rdata),
      .s_axil_rresp_o  (axil.rresp),
      .s_axil_rvalid_o (axil.rvalid),
      .s_axil_rready_i (axil.rready),
      .m_axi_awid_o    (m_awid),
      .m_axi_awaddr_o  (m_awaddr),
      .m_axi_awlen_o   (m_awlen),
      .m_axi_awsize_o  (m_awsize),
      .m_axi_awburst_o (m_awburst),
      .m_axi_awcache_o (m_awcache),
      .m_axi_awprot_o  (m_awprot),
      .m_axi_awvalid_o (m_awvalid),
      .m_axi_awready_i (m_awready),
      .m_axi_wdata_o   (m_wdata),
      .m_axi_wstrb_o   (m_wstrb),
      .m_axi_wlast_o   (m_wlast),
      .m_axi_wvalid_o  (m_wvalid),
      .m_axi_wready_i  (m_wready),
      .m_axi_bid_i     (m_bid),
      .m_axi_bresp_i   (m_bresp),
      .m_axi_bvalid_i  (m_bvalid),
      .m_axi_bready_o  (m_bready),
      .irq_o           (irq)
  );

  hwk_env_axi_mem u_mem (
      .clk_i    (clk_core),
      .rst_ni   (rst_core_n),
      .awid_i   (m_awid),
      .awaddr_i (m_awaddr),
      .awlen_i  (m_awlen),
      .awsize_i (m_awsize),
      .awburst_i(m_awburst),
      .awcache_i(m_awcache),
      .awprot_i (m_awprot),
      .awvalid_i(m_awvalid),
      .awready_o(m_awready),
      .wdata_i  (m_wdata),
      .wstrb_i  (m_wstrb),
      .wlast_i  (m_wlast),
      .wvalid_i (m_wvalid),
      .wready_o (m_wready),
      .bid_o    (m_bid),
      .bresp_o  (m_bresp),
      .bvalid_o (m_bvalid),
      .bready_i (m_bready)
  );

  // test state
  int unsigned              seed;
  longint                   max_cycles;
  longint                   cycle = 0;
  hwk_env_rng               rng;
  hwk_env_sig_gen           gen;
  hwk_env_sat               sat;
  hwk_env_axil_driver       host;
  int                       errors = 0;

  // front end: samples change on the falling edge, and every rising edge is logged
  source_e                  source = SourceHold;
  bit                       sample_clock_on = 1'b1;
  longint                   edges = 0;
  logic               [7:0] edge_l1                [$];
  logic               [7:0] edge_l2                [$];
  longint                   mark_left = 0;
  longint                   signal_edge = -1;

  function automatic void present_next();
    case (source)
      SourceHold: begin
        pins_l1 = {HoldCode, HoldCode};
        pins_l2 = {HoldCode, HoldCode};
      end
      SourceMark: begin
        pins_l1 = {MarkCode, MarkCode};
        pins_l2 = {MarkCode, MarkCode};
      end
      default: gen.next_pair(pins_l1, pins_l2);
    endcase
  endfunction

  initial begin
    pins_l1 = {HoldCode, HoldCode};
    pins_l2 = {HoldCode, HoldCode};
    forever begin
      #(SampleHalfPs * 1ps);
      if (sample_clock_on) begin
        clk_sample = 1'b1;
        edge_l1.push_back(pins_l1);
        edge_l2.push_back(pins_l2);
        edges++;
        #(SampleHalfPs * 1ps);
        clk_sample = 1'b0;
        if (source == SourceMark) begin
          mark_left--;
          if (mark_left == 0) begin
            source = SourceSignal;
            signal_edge = edges;
          end
        end
        present_next();
      end
    end
  end

  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) fail_now($sformatf("watchdog after %0d core cycles", cycle));
  end

  function automatic void note_error(string text);
    errors++;
    if (errors <= 20) $display("[%0t] error: %s", $time, text);
  endfunction

  function automatic void fail_now(string text);
    $display("TEST FAILED %s", text);
    $fatal(1, "%s", text);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk_core);
  endtask

  task automatic expect_write(logic [15:0] addr, logic [31:0] data, string what);
    logic [1:0] resp;
    host.write(addr, data, resp);
    if (resp != RespOkay)
      note_error($sformatf("%s: write %h to %h answered %0d", what, data, addr, resp));
  endtask

  task automatic read_word(logic [15:0] addr, output logic [31:0] data, input string what);
    logic [1:0] resp;
    host.read(addr, data, resp);
    if (resp != RespOkay) note_error($sformatf("%s: read of %h answered %0d", what, addr, resp));
  endtask

  // sample index to the value on the pins at its edge
  longint edge_of_index;

  function automatic sample_t sample_at(bit band, longint index);
    longint position;
    position = index + edge_of_index;
    if (position < 0 || position >= longint'(edge_l1.size())) begin
      fail_now($sformatf("sample %0d was never driven", index));
    end
    return band == BandL1 ? sample_t'(edge_l1[position]) : sample_t'(edge_l2[position]);
  endfunction

  // Index 0 is only known as the first sample after the core reset, so the bench stops the
  // sample clock and reads the index. Captured samples that the index does not count yet are
  // found with one histogram window opened during the stop, because the window starts at the
  // next sample to be counted.
  task automatic find_index_origin();
    logic   [31:0] index_low;
    logic   [31:0] index_high;
    logic   [31:0] value;
    logic   [31:0] held;
    logic   [31:0] marked;
    longint        stop_edges;
    longint        pending;

    @(negedge clk_sample);
    sample_clock_on = 1'b0;
    wait_cycles(300);
    stop_edges = edges;
    read_word(RegSampleIndexLo, index_low, "SAMPLE_INDEX_LO");
    read_word(RegSampleIndexHi, index_high, "SAMPLE_INDEX_HI");
    expect_write(RegHistWindow, HistWindow, "HIST_WINDOW");
    expect_write(RegHistCtrl, 32'd1, "HIST_CTRL");
    wait_cycles(20);

    // the value on the pins still belongs to the hold source
    source = SourceMark;
    mark_left = MarkEdges;
    present_next();
    sample_clock_on = 1'b1;

    value = 0;
    while (value == 0) begin
      wait_cycles(64);
      read_word(RegHistSeq, value, "HIST_SEQ");
    end
    read_word(RegHistBin + 16'(4 * (int'($signed(HoldCode)) + 8)), held, "HIST_BIN hold code");
    read_word(RegHistBin + 16'(4 * (int'($signed(MarkCode)) + 8)), marked, "HIST_BIN mark code");
    pending = longint'(held);
    if (held + marked != HistWindow || held > 4) begin
      fail_now($sformatf("first histogram window holds %0d hold and %0d mark samples", held, marked
               ));
    end
    edge_of_index = stop_edges - pending - longint'({index_high, index_low});
    $display(
        "[%0t] clock stopped after %0d edges at sample index %0d, %0d captured samples pending",
        $time, stop_edges, {index_high, index_low}, pending);
  endtask

  // signal truth
  longint signal_first_index;

  function automatic real true_code(longint index);
    real t;
    t = real'(index - signal_first_index) / SampleRateHz;
    return sat.code_phase_chips + ChipRateHz * t + sat.doppler_hz * t / L1CyclesPerChip;
  endfunction

  // reference model of the one channel and its back end
  hwk_model_be_pkg::hwk_be_config be_cfg;
  hwk_model_be_pkg::hwk_be_model  be;
  hwk_model_pkg::hwk_chan_model   chan_model;

  function automatic void model_record(hwk_env_chan_cfg cfg, longint epoch_sample,
                                       output record_words_t want, output bit found);
    hwk_model_pkg::hwk_chan_config mcfg;
    latch_t                        latch;
    epoch_fields_t                 fields;
    bit                            latch_found;
    bit                            fields_found;
    sample_t                       samples      [256];

    mcfg = new();
    mcfg.mode = chan_mode_e'(cfg.mode);
    mcfg.prn = cfg.prn;
    mcfg.gen = generation_t'(cfg.gen);
    mcfg.early_spacing = cfg.early_spacing;
    mcfg.very_early_spacing = cfg.very_early_spacing;
    mcfg.start_block = cfg.start_block;
    mcfg.carr_int = cfg.carr_int;
    mcfg.carr_frac = cfg.carr_frac;
    mcfg.code_frac = cfg.code_frac;
    mcfg.code_chip = cfg.code_chip;
    mcfg.code_period = cfg.code_period;
    mcfg.rates = '0;
    mcfg.rates.carr_rate = cfg.carr_rate;
    mcfg.rates.code_rate = cfg.code_rate;
    mcfg.rates.int_len = int_len_t'(cfg.int_len);
    mcfg.cm_reset = cfg.cm_reset[26:0];
    mcfg.cl_reset = cfg.cl_reset[26:0];
    mcfg.hold = cfg.hold;
    mcfg.coef_set = 2'(cfg.coef_set);
    chan_model = new(cfg.chan);
    be.attach(cfg.chan, chan_model);
    be.install(cfg.chan, mcfg);

    latch_found  = 1'b0;
    fields_found = 1'b0;
    for (longint block = longint'(cfg.start_block); block <= epoch_sample / 256; block++) begin
      hwk_model_pkg::block_events_t   events;
      hwk_model_pkg::hwk_block_result result;
      for (int k = 0; k < 256; k++) samples[k] = sample_at(BandL1, 256 * block + k);
      events = '{epoch_valid: 1'b0, epoch_offset: 0, snap_valid: 1'b0, snap_offset: 0};
      if (block == epoch_sample / 256) begin
        events.epoch_valid  = 1'b1;
        events.epoch_offset = int'(epoch_sample % 256);
      end
      result = new();
      chan_model.process_block(longint'(block), samples, events, result);
      foreach (result.latches[k]) begin
        if (result.latches[k].kind == LatchEpoch) begin
          latch = result.latches[k];
          latch_found = 1'b1;
        end
      end
      foreach (result.entries[k]) begin
        hwk_model_be_pkg::dump_info_t info;
        epoch_fields_t                entry_fields;
        bit                           entry_fields_valid;
        be.process(result.entries[k], info, entry_fields, entry_fields_valid);
        if (result.entries[k].kind == EntryDump) begin
          $display("model dump at sample %0d: prompt %0d %0d", result.entries[k].sample,
                   $signed(result.entries[k].acc[ArmPrompt][SlotCm].i),
                   $signed(result.entries[k].acc[ArmPrompt][SlotCm].q));
        end
        if (entry_fields_valid) begin
          fields = entry_fields;
          fields_found = 1'b1;
        end
      end
    end
    found = latch_found && fields_found;
    if (found) begin
      hwk_model_be_pkg::build_record(latch, fields, chan_mode_e'(cfg.mode), 1'b1, 1'b0, 1'b0, 32'd1,
                                     want);
    end
  endfunction

  // loop gains of set 0, the pull-in set of the closed-loop benches
  task automatic program_loops();
    int gains[7][2] = '{
        '{614, 10},
        '{199, 10},
        '{0, 20},
        '{1024, 10},
        '{0, 0},
        '{512, 10},
        '{256, 14}
    };
    int l1_if;
    l1_if = int'(longint'(IfL1Hz / SampleRateHz * 4294967296.0));
    expect_write(RegL1IfRate, l1_if, "L1_IF_RATE");
    be_cfg.l1_if_rate = l1_if;
    for (int which = 0; which < 7; which++) begin
      logic [31:0] word;
      word = (32'(gains[which][1]) << 16) | (32'(gains[which][0]) & 32'h0000_FFFF);
      expect_write(RegCoefC1 + 16'(4 * which), word, "COEF set 0");
      be_cfg.coef[0][which] = word;
    end
  endtask

  task automatic run_test();
    hwk_env_chan_cfg        cfg;
    logic            [31:0] status;
    logic            [ 1:0] resp;
    longint                 start_block;
    longint                 epoch_sample;
    real                    position;
    record_words_t          want;
    record_words_t          seen;
    bit                     found;
    longint                 start_cycle;
    int unsigned            staging_errors;

    // resets in the order of a power-up, the sample side first
    repeat (4) @(negedge clk_sample);
    rst_sample_n = 1'b1;
    wait_cycles(200);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    host.idle();
    repeat (40) @(negedge clk_sample);

    find_index_origin();
    while (signal_edge < 0) @(negedge clk_sample);
    signal_first_index = signal_edge - edge_of_index;
    start_cycle = cycle;

    // one C/A channel from block 1, a code epoch about 370 samples into its visit
    start_block = 1;
    cfg = new();
    cfg.chan = rng.below(NumL1Channels);
    cfg.mode = ModeCa;
    cfg.prn = sat.prn;
    cfg.start_block = start_block;
    cfg.int_len = 1;
    cfg.hold = 1'b0;
    cfg.coef_set = 0;
    cfg.early_spacing = 512;
    cfg.very_early_spacing = 1024;
    cfg.carr_rate = int'(longint'((IfL1Hz + sat.doppler_hz) / SampleRateHz * 4294967296.0));
    cfg.carr_frac = rng.next32();
    cfg.carr_int = rng.next32();
    cfg.code_rate = int'(longint'((ChipRateHz + sat.doppler_hz / L1CyclesPerChip)
                                  / SampleRateHz * 4294967296.0));
    position = true_code(256 * start_block);
    position = position - real'(CaLength) * $floor(position / real'(CaLength));
    cfg.code_chip = int'($floor(position)) % CaLength;
    cfg.code_frac = int'(longint'((position - $floor(position)) * 4294967296.0));
    cfg.code_period = rng.below(CaPeriodsPerBit);
    cfg.set_code_state();
    host.chan_status(cfg.chan, status);
    host.stage(cfg, staging_errors);
    if (staging_errors != 0) note_error($sformatf("staging of %s refused", cfg.describe()));
    host.commit(cfg.chan, resp);
    if (resp != RespOkay) fail_now($sformatf("commit of %s answered %0d", cfg.describe(), resp));
    cfg.gen = int'(status[15:8]) + 1;
    $display("[%0t] committed %s", $time, cfg.describe());

    // the first epoch two blocks after the dump's update takes effect
    epoch_sample = 256 * (start_block + 3) + longint'(rng.below(256));
    expect_write(RegEpochPeriod, EpochPeriod, "EPOCH_PERIOD");
    expect_write(RegEpochStartLo, epoch_sample[31:0], "EPOCH_START_LO");
    expect_write(RegEpochStartHi, epoch_sample[63:32], "EPOCH_START_HI");
    expect_write(RegEpochCtrl, 32'd1, "EPOCH_CTRL");
    program_loops();
    expect_write(RegMeasBaseLo, RingBase[31:0], "MEAS_BASE_LO");
    expect_write(RegMeasBaseHi, 32'(RingBase[39:32]), "MEAS_BASE_HI");
    expect_write(RegMeasSize, RingSize, "MEAS_SIZE");
    expect_write(RegMeasRd, 32'd0, "MEAS_RD");
    expect_write(RegMeasCtrl, 32'd1, "MEAS_CTRL");

    while (u_mem.completed.size() == 0) wait_cycles(256);
    $display("[%0t] first record written %0d core cycles after the signal started", $time,
             cycle - start_cycle);

    // the record against the model
    model_record(cfg, epoch_sample, want, found);
    if (!found) fail_now($sformatf("the model has no record of epoch %0d", epoch_sample));
    seen = u_mem.completed[0].data;
    if (u_mem.completed[0].addr !== RingBase || u_mem.completed[0].id !== 4'd0) begin
      note_error($sformatf(
                 "first record at %h with ID %0d", u_mem.completed[0].addr, u_mem.completed[0].id));
    end
    for (int word = 0; word < 8; word++) begin
      $display("record word %0d: %h (model %h)", word, seen[word], want[word]);
      if (seen[word] !== want[word]) begin
        note_error($sformatf("record word %0d: %h, expected %h", word, seen[word], want[word]));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200_000;
    $display("test gate_test seed %0d", seed);
    rng = new(64'(seed));
    gen = new(64'(seed) * 7919 + 17);
    sat = new();
    sat.prn = 1 + rng.below(32);
    sat.doppler_hz = real'(rng.range(-3000, 3000));
    sat.code_phase_chips = 1000.5 - 256.0 / 16.0;
    sat.carrier_phase_cycles = rng.uniform();
    sat.cn0_dbhz = 45.0;
    gen.add(sat);
    host = new(axil, rng);
    host.idle();
    be_cfg = new();
    be = new(be_cfg);

    run_test();

    errors += u_mem.errors + int'(host.timeouts);
    if (errors == 0) begin
      $display("TEST PASSED gate_test: first record bit exact after %0d core cycles", cycle);
    end else begin
      fail_now($sformatf("%0d errors", errors));
    end
    $finish;
  end

endmodule
