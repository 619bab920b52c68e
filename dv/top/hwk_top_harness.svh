  import hwk_pkg::*;
  import hwk_env_pkg::*;
  import hwk_env_regs_pkg::*;

  // Helpers called from many places are kept out of line (no_inline_task), because Verilator
  // otherwise copies every call into the test coroutine and gcc then takes many minutes on it.
  // None of them drives a DUT input (the resets stay in reset_all and run_bench), so the IMPURE
  // warning about their references to bench variables is waived.
  /* verilator lint_off IMPURE */

  typedef hwk_model_pkg::hwk_chan_model chan_model_t;
  typedef hwk_model_pkg::hwk_chan_config model_cfg_t;
  typedef hwk_model_pkg::hwk_block_result block_result_t;
  typedef hwk_model_be_pkg::hwk_be_model be_model_t;
  typedef hwk_model_be_pkg::hwk_be_config be_config_t;
  typedef hwk_model_be_pkg::dump_info_t dump_info_t;

  // clocks and resets
  logic clk_core = 1'b0;
  logic rst_core_n;
  logic rst_sample_n;
  logic clk_sample;
  logic [3:0] l1_i;
  logic [3:0] l1_q;
  logic [3:0] l2_i;
  logic [3:0] l2_q;
  logic irq;

  always #(CorePeriodPs / 2 * 1ps) clk_core = ~clk_core;

  hwk_env_axil_if axil (
    .clk  (clk_core),
    .rst_n(rst_core_n)
  );

  logic [3:0]  m_awid;
  logic [39:0] m_awaddr;
  logic [7:0]  m_awlen;
  logic [2:0]  m_awsize;
  logic [1:0]  m_awburst;
  logic [3:0]  m_awcache;
  logic [2:0]  m_awprot;
  logic        m_awvalid;
  logic        m_awready;
  logic [63:0] m_wdata;
  logic [7:0]  m_wstrb;
  logic        m_wlast;
  logic        m_wvalid;
  logic        m_wready;
  logic [3:0]  m_bid;
  logic [1:0]  m_bresp;
  logic        m_bvalid;
  logic        m_bready;

  hwk_env_rf u_rf (
    .clk_sample_o(clk_sample),
    .l1_i_o      (l1_i),
    .l1_q_o      (l1_q),
    .l2_i_o      (l2_i),
    .l2_q_o      (l2_q)
  );

  hwk_top dut (
    .clk_core_i      (clk_core),
    .rst_core_ni     (rst_core_n),
    .clk_sample_i    (clk_sample),
    .rst_sample_ni   (rst_sample_n),
    .l1_i_i          (l1_i),
    .l1_q_i          (l1_q),
    .l2_i_i          (l2_i),
    .l2_q_i          (l2_q),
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

  bind hwk_corr_top hwk_env_corr_mon u_env_corr_mon (.*);
  bind hwk_sp_top hwk_env_ring_mon u_env_ring_mon (.*);

  // no transfer is accepted or offered while the core is in reset
  int reset_cycles = 0;

  always @(posedge clk_core) begin
    reset_cycles <= rst_core_n ? 0 : reset_cycles + 1;
    if (reset_cycles >= 2) begin
      if (axil.awready === 1'b1 || axil.wready === 1'b1 || axil.arready === 1'b1) begin
        fail_now("an AXI4-Lite ready is high during the core reset");
      end
      if (m_awvalid === 1'b1 || m_wvalid === 1'b1) fail_now("an AXI4 valid is high during the core reset");
    end
  end

  // test state
  string              test_name;
  int unsigned        seed;
  longint             cycle = 0;
  longint             max_cycles;
  hwk_env_rng         rng;
  hwk_env_sig_gen     gen;
  hwk_env_axil_driver host;
  hwk_env_scoreboard  sb;
  int                 errors = 0;
  string              first_error = "";

  // per-channel reference state
  chan_model_t        models[NumChannels];
  hwk_env_chan_cfg    installs[NumChannels][$];
  hwk_env_chan_cfg    running_cfg[NumChannels][$];
  int                 generation[NumChannels];
  longint             model_block = -1;
  dump_obs_t          model_dumps[NumChannels][$];
  bit                 use_model = 1'b1;
  bit                 model_skip[NumChannels];
  bit                 nco_closed_form = 1'b1;

  // closed-loop reference
  be_config_t         be_cfg;
  be_model_t          be;
  dump_info_t         dump_infos[NumChannels][$];
  epoch_fields_t      model_fields[longint];
  latch_t             model_epoch_latches[longint];

  // alignment of sample index 0 within the front-end history
  longint             sample_offset = -1;
  longint             align_base = 0;
  bit                 align_l1_only = 1'b0;
  int                 streams_checked = 0;

  // epoch schedule as programmed
  bit                 epoch_enabled = 1'b0;
  longint             epoch_first;
  longint             epoch_period;

  int    progress_interval = 0;
  string step_name = "reset";

  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    if (progress_interval > 0 && cycle % progress_interval == 0) begin
      $display("[%0t] cycle %0d round %0d samples %0d ring beats %0d entries %0d latches %0d (%s)",
               $time, cycle, dut.round, dut.sample_index, mon_ring_beats, entry_log.size(),
               latch_log.size(), step_name);
    end
    if (cycle == max_cycles) begin
      fail_now($sformatf("watchdog after %0d core cycles", cycle));
    end
  end

  function automatic void note_error(string text);
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= 20) $display("[%0t] error: %s", $time, text);
  endfunction

  function automatic void fail_now(string text);
    $display("TEST FAILED %s", text);
    $fatal(1, "%s", text);
  endfunction

  // samples and blocks
  function automatic logic [7:0] history(bit band, longint index);
    if (band == BandL1) return gen.hist_l1[index];
    return gen.hist_l2[index];
  endfunction

  function automatic longint samples_available();
    if (sample_offset < 0) return 0;
    return longint'(gen.hist_l1.size()) - sample_offset;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk_core);
  endtask

  task automatic wait_round(longint block);
    /*verilator no_inline_task*/
    step_name = $sformatf("waiting for round %0d", block);
    while (longint'(dut.round) < block || !rst_core_n) @(posedge clk_core);
  endtask

  task automatic wait_block_written(longint block);
    /*verilator no_inline_task*/
    while (longint'(dut.sample_index) < 256 * (block + 1)) @(posedge clk_core);
  endtask

  // find sample index 0 in the history from the first ring stream. A nearly silent L2 band can
  // match at many offsets, so closed-loop runs with weak noise align on the L1 ring only.
  task automatic align();
    /*verilator no_inline_task*/
    stream_obs_t stream;
    bit found;
    mon_keep_streams = 1'b1;
    while (sample_offset < 0) begin
      while (mon_streams.size() == 0) @(posedge clk_core);
      stream = mon_streams.pop_front();
      if (align_l1_only && stream.band != BandL1) continue;
      found = 1'b0;
      for (longint block = stream.ring_block; block <= stream.written_block && !found;
           block += RingBlocks) begin
        for (longint offset = align_base; offset < align_base + 4096 && !found; offset++) begin
          bit match;
          match = 1'b1;
          for (int k = 0; k < 256 && match; k++) begin
            longint index;
            index = offset + 256 * block + k;
            if (index >= gen.hist_l1.size() || history(stream.band, index) != stream.samples[k]) begin
              match = 1'b0;
            end
          end
          if (match) begin
            sample_offset = offset;
            found = 1'b1;
          end
        end
      end
      if (!found) begin
        fail_now($sformatf("ring stream of band %0d block %0d matches no front-end samples",
                           stream.band, stream.ring_block));
      end
      $display("[%0t] sample index 0 is front-end sample %0d", $time, sample_offset);
    end
  endtask

  // every later ring stream must carry the samples of its block
  function automatic void check_streams();
    /*verilator no_inline_task*/
    while (sample_offset >= 0 && mon_streams.size() > 0) begin
      stream_obs_t stream;
      longint block;
      stream = mon_streams.pop_front();
      block = stream.written_block - ((stream.written_block - stream.ring_block) % RingBlocks);
      for (int k = 0; k < 256; k++) begin
        if (history(stream.band, sample_offset + 256 * block + k) != stream.samples[k]) begin
          note_error($sformatf("ring stream band %0d block %0d sample %0d: expected %h, seen %h",
                               stream.band, block, k, history(stream.band,
                               sample_offset + 256 * block + k), stream.samples[k]));
          break;
        end
      end
      streams_checked++;
    end
  endfunction

  // configuration and model
  function automatic hwk_env_chan_cfg new_ca(int unsigned chan, longint unsigned start,
                                             real doppler_hz, real code_chips);
    /*verilator no_inline_task*/
    hwk_env_chan_cfg cfg;
    cfg = new();
    cfg.chan = chan;
    cfg.mode = ModeCa;
    cfg.early_spacing = rng.below(2049);
    cfg.very_early_spacing = rng.below(2049);
    cfg.prn = chan % 32 + 1;
    cfg.start_block = start;
    cfg.int_len = 1;
    cfg.carr_rate = int'(longint'((IfL1Hz + doppler_hz) / SampleRateHz * 4294967296.0));
    cfg.carr_frac = rng.next32();
    cfg.carr_int = rng.next32();
    cfg.code_rate = int'(longint'((ChipRateHz + doppler_hz / L1CyclesPerChip) / SampleRateHz
                                  * 4294967296.0));
    cfg.code_chip = int'($floor(code_chips)) % CaLength;
    cfg.code_frac = int'(longint'((code_chips - $floor(code_chips)) * 4294967296.0));
    if (cfg.code_chip == 0 && cfg.code_frac < cfg.code_rate) cfg.code_frac = cfg.code_rate;
    cfg.code_period = rng.below(CaPeriodsPerBit);
    cfg.set_code_state();
    return cfg;
  endfunction

  function automatic hwk_env_chan_cfg new_cm(int unsigned chan, longint unsigned start,
                                             real doppler_hz);
    /*verilator no_inline_task*/
    hwk_env_chan_cfg cfg;
    cfg = new();
    cfg.chan = chan;
    cfg.mode = ModeCm;
    cfg.early_spacing = rng.below(2049);
    cfg.very_early_spacing = rng.below(2049);
    cfg.prn = (chan - NumL1Channels) % 32 + 1;
    cfg.start_block = start;
    cfg.int_len = 1;
    cfg.cm_reset = rng.next32() & 32'h07FF_FFFF;
    cfg.cl_reset = rng.next32() & 32'h07FF_FFFF;
    if (cfg.cm_reset == 0) cfg.cm_reset = 1;
    if (cfg.cl_reset == 0) cfg.cl_reset = 1;
    cfg.carr_rate = int'(longint'((IfL2Hz + doppler_hz) / SampleRateHz * 4294967296.0));
    cfg.carr_frac = rng.next32();
    cfg.carr_int = rng.next32();
    cfg.code_rate = int'(longint'((ChipRateHz + doppler_hz / L2CyclesPerChip) / SampleRateHz
                                  * 4294967296.0));
    cfg.code_chip = rng.below(L2CompositeLength - 1) + 1;
    cfg.code_frac = rng.next32();
    cfg.code_period = rng.below(CmPeriodsPerCl);
    cfg.set_code_state();
    return cfg;
  endfunction

  function automatic model_cfg_t to_model(hwk_env_chan_cfg cfg, int gen_value);
    /*verilator no_inline_task*/
    model_cfg_t mcfg;
    mcfg = new();
    mcfg.mode = chan_mode_e'(cfg.mode);
    mcfg.prn = cfg.prn;
    mcfg.gen = generation_t'(gen_value);
    mcfg.early_spacing = cfg.early_spacing;
    mcfg.very_early_spacing = cfg.very_early_spacing;
    mcfg.start_block = cfg.start_block;
    mcfg.carr_int = cfg.carr_int;
    mcfg.carr_frac = cfg.carr_frac;
    mcfg.code_frac = cfg.code_frac;
    mcfg.code_chip = cfg.code_chip;
    mcfg.code_period = cfg.code_period;
    mcfg.rates = rates_of(cfg);
    mcfg.cm_reset = cfg.cm_reset[26:0];
    mcfg.cl_reset = cfg.cl_reset[26:0];
    mcfg.hold = cfg.hold;
    mcfg.coef_set = 2'(cfg.coef_set);
    return mcfg;
  endfunction

  function automatic nco_rates_t rates_of(hwk_env_chan_cfg cfg);
    nco_rates_t rates;
    rates = '0;
    rates.carr_rate = cfg.carr_rate;
    rates.code_rate = cfg.code_rate;
    rates.aid_en = cfg.aid_en;
    rates.int_len = int_len_t'(cfg.int_len);
    return rates;
  endfunction

  // stage and commit one channel, expecting the commit to be accepted
  task automatic start_channel(hwk_env_chan_cfg cfg);
    /*verilator no_inline_task*/
    int unsigned errors_staged;
    logic [1:0] resp;
    logic [31:0] status;
    host.chan_status(cfg.chan, status);
    host.stage(cfg, errors_staged);
    if (errors_staged != 0) note_error($sformatf("staging of %s refused", cfg.describe()));
    host.commit(cfg.chan, resp);
    if (resp != RespOkay) begin
      note_error($sformatf("commit of %s answered %0d", cfg.describe(), resp));
      return;
    end
    generation[cfg.chan] = int'(status[15:8]) + 1;
    cfg.gen = generation[cfg.chan];
    installs[cfg.chan].push_back(cfg);
  endtask

  function automatic block_result_t run_model(int chan, longint block, sample_t samples[256]);
    /*verilator no_inline_task*/
    hwk_model_pkg::block_events_t events;
    block_result_t result;
    events = '{epoch_valid: 1'b0, epoch_offset: 0, snap_valid: 1'b0, snap_offset: 0};
    if (epoch_enabled) begin
      longint first_in_block;
      first_in_block = epoch_first;
      if (256 * block > epoch_first) begin
        first_in_block = epoch_first + ((256 * block - epoch_first + epoch_period - 1)
                                        / epoch_period) * epoch_period;
      end
      if (first_in_block >= 256 * block && first_in_block < 256 * (block + 1)) begin
        events.epoch_valid = 1'b1;
        events.epoch_offset = int'(first_in_block - 256 * block);
      end
    end
    result = new();
    models[chan].process_block(longint'(block), samples, events, result);
    return result;
  endfunction

  function automatic longint key(int chan, longint sample);
    return sample * 64 + longint'(chan);
  endfunction

  // advance the model over every block whose samples exist and whose round has started
  function automatic void feed_model(longint limit);
    /*verilator no_inline_task*/
    sample_t samples_l1[256];
    sample_t samples_l2[256];
    if (sample_offset < 0) return;
    while (model_block < limit && samples_available() >= 256 * (model_block + 1)) begin
      if (model_block < 0) begin
        model_block = 0;
        continue;
      end
      for (int k = 0; k < 256; k++) begin
        samples_l1[k] = history(BandL1, sample_offset + 256 * model_block + k);
        samples_l2[k] = history(BandL2, sample_offset + 256 * model_block + k);
      end

      // Every install of a block comes before the block's first visit, so an aided L2 channel
      // takes its terms from the L1 rate in force, not from an L1 dump of the same block.
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (installs[chan].size() > 0 && longint'(installs[chan][0].start_block) == model_block)
        begin
          hwk_env_chan_cfg cfg;
          cfg = installs[chan].pop_front();
          running_cfg[chan].push_back(cfg);
          if (be != null) be.install(chan, to_model(cfg, cfg.gen));
          else begin
            if (models[chan] == null) models[chan] = new(chan);
            models[chan].install(to_model(cfg, cfg.gen));
          end
        end
      end

      for (int chan = 0; chan < NumChannels; chan++) begin
        block_result_t result;
        writeback_t    wb;
        logic          [4:0] wb_mask;
        if (running_cfg[chan].size() == 0 || running_cfg[chan][$].mode == ModeOff) continue;
        if (!use_model || model_skip[chan]) continue;
        if (chan < NumL1Channels) result = run_model(chan, model_block, samples_l1);
        else result = run_model(chan, model_block, samples_l2);
        foreach (result.entries[k]) begin
          be_entry_t entry;
          entry.kind = result.entries[k].kind;
          entry.chan = channel_t'(result.entries[k].chan);
          entry.gen = result.entries[k].gen;
          entry.block = block_t'(result.entries[k].sample >> OffsetW);
          entry.offset = offset_t'(result.entries[k].sample);
          entry.period = (entry.kind == EntryDump) ? period_count_t'(result.entries[k].code_period)
              : '0;
          sb.add_entry(entry, result.entries[k].acc, {result.entries[k].prompt_cl_free,
                                                       result.entries[k].cl_unknown});
          if (entry.kind == EntryDump) begin
            model_dumps[chan].push_back('{entry: entry, acc: result.entries[k].acc, cycle: 0});
          end
        end
        foreach (result.latches[k]) begin
          sb.add_latch(result.latches[k]);
          if (result.latches[k].kind == LatchEpoch) begin
            model_epoch_latches[key(chan, longint'(result.latches[k].sample))] = result.latches[k];
          end
        end

        // The back end's updates act from the next block, so the write-back's mask is taken
        // from the mode the block ran in, before a dump's update can switch it.
        wb_mask = {models[chan].prompt_cl_free_now(), models[chan].cl_unknown_now()};

        // back end in queue order, so the updates land before the next block
        if (be != null) foreach (result.entries[k]) begin
          dump_info_t    info;
          epoch_fields_t fields;
          bit            fields_valid;
          be.process(result.entries[k], info, fields, fields_valid);
          if (result.entries[k].kind == EntryDump) dump_infos[chan].push_back(info);
          if (fields_valid) model_fields[key(chan, longint'(result.entries[k].sample))] = fields;
        end
        wb = '0;
        wb.chan = channel_t'(chan);
        wb.gen = models[chan].gen;
        wb.block = block_t'(model_block);
        wb.dumped = result.dumped;
        wb.dyn.nco = result.nco;
        wb.dyn.acc = models[chan].acc;
        sb.add_wb(wb, wb_mask);
      end
      model_block++;
    end
  endfunction

  function automatic hwk_env_chan_cfg cfg_for(int chan, longint block);
    /*verilator no_inline_task*/
    hwk_env_chan_cfg best;
    best = null;
    foreach (running_cfg[chan][k]) begin
      if (longint'(running_cfg[chan][k].start_block) <= block) best = running_cfg[chan][k];
    end
    foreach (installs[chan][k]) begin
      if (longint'(installs[chan][k].start_block) <= block) best = installs[chan][k];
    end
    return best;
  endfunction

  // open-loop phases follow from the staged values alone
  function automatic void closed_form_wb(writeback_t wb);
    /*verilator no_inline_task*/
    hwk_env_chan_cfg cfg;
    nco_state_t want;
    cfg = cfg_for(int'(wb.chan), longint'(wb.block));
    if (cfg == null || !cfg.hold || cfg.aid_en || !nco_closed_form) return;
    want = hwk_env_nco_ref::at(cfg, 256 * (longint'(wb.block) + 1));
    if (wb.dyn.nco !== want) begin
      note_error($sformatf("ch%0d block %0d: write-back nco %s differs from the increment sum %s",
                           wb.chan, wb.block, hwk_env_scoreboard::nco_text(wb.dyn.nco),
                           hwk_env_scoreboard::nco_text(want)));
    end
  endfunction

  function automatic void closed_form_latch(latch_t latch);
    /*verilator no_inline_task*/
    hwk_env_chan_cfg cfg;
    nco_state_t want;
    cfg = cfg_for(int'(latch.chan), longint'(latch.sample >> OffsetW));
    if (cfg == null || !cfg.hold || cfg.aid_en || !nco_closed_form) return;
    want = hwk_env_nco_ref::at(cfg, latch.sample);
    if (latch.nco !== want || latch.rates.carr_rate !== cfg.carr_rate
        || latch.rates.code_rate !== cfg.code_rate) begin
      note_error($sformatf("ch%0d latch at %0d: %s %s, increment sum gives %s R %0d V %h",
                           latch.chan, latch.sample, hwk_env_scoreboard::nco_text(latch.nco),
                           hwk_env_scoreboard::rates_text(latch.rates),
                           hwk_env_scoreboard::nco_text(want), cfg.carr_rate, cfg.code_rate));
    end
  endfunction

  // move monitor traffic into the scoreboard
  longint seen_wbs_count[NumChannels];
  dump_obs_t entry_log[$];
  writeback_t wb_log[NumChannels][$];
  latch_t latch_log[$];

  function automatic void collect();
    /*verilator no_inline_task*/
    while (mon_entries.size() > 0) begin
      dump_obs_t item;
      item = mon_entries.pop_front();
      entry_log.push_back(item);
      sb.seen_entry(item);
    end
    while (mon_latches.size() > 0) begin
      latch_obs_t item;
      item = mon_latches.pop_front();
      latch_log.push_back(item.latch);
      closed_form_latch(item.latch);
      sb.seen_latch(item.latch);
    end
    while (mon_writebacks.size() > 0) begin
      wb_obs_t item;
      item = mon_writebacks.pop_front();
      if (item.wb.chan < NumChannels) seen_wbs_count[item.wb.chan]++;
      if (item.wb.chan < NumChannels) wb_log[item.wb.chan].push_back(item.wb);
      closed_form_wb(item.wb);
      sb.seen_wb(item.wb);
    end
    check_streams();
  endfunction

  // background checking while a test runs
  bit checking = 1'b0;

  task automatic background_check();
    forever begin
      wait_cycles(512);
      if (!checking) continue;
      collect();
      if (use_model) begin
        feed_model(longint'(dut.round) + 1);
        sb.compare();
      end
    end
  endtask

  // settle traffic up to the given round and report leftovers
  task automatic settle(longint done_block);
    /*verilator no_inline_task*/
    wait_round(done_block + 2);
    wait_cycles(2000);
    collect();
    if (use_model) begin
      feed_model(done_block + 1);
      sb.finish(done_block);
    end
  endtask

  // resets
  task automatic reset_all();
    rst_core_n = 1'b0;
    rst_sample_n = 1'b0;
    wait_cycles(20);
    rst_sample_n = 1'b1;
    wait_cycles(200);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    host.idle();
    wait_cycles(10);
  endtask

  task automatic expect_read(logic [15:0] addr, logic [31:0] mask, logic [31:0] want,
                             logic [1:0] want_resp, string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic [1:0] resp;
    step_name = what;
    host.read(addr, data, resp);
    if (resp != want_resp || (data & mask) != (want & mask)) begin
      note_error($sformatf("%s: read %h gave %h resp %0d, expected %h resp %0d", what, addr,
                           data & mask, resp, want & mask, want_resp));
    end
  endtask

  task automatic expect_write(logic [15:0] addr, logic [31:0] data, logic [1:0] want_resp,
                              string what);
    /*verilator no_inline_task*/
    logic [1:0] resp;
    step_name = what;
    host.write(addr, data, resp);
    if (resp != want_resp) begin
      note_error($sformatf("%s: write %h to %h answered %0d, expected %0d", what, data, addr,
                           resp, want_resp));
    end
  endtask

  task automatic enable_epochs(longint first, longint period);
    /*verilator no_inline_task*/
    logic [1:0] resp;
    host.program_epochs(first, int'(period), resp);
    if (resp != RespOkay) note_error($sformatf("epoch programming answered %0d", resp));
    epoch_enabled = 1'b1;
    epoch_first = first;
    epoch_period = period;
  endtask

  task automatic current_round(output longint round);
    /*verilator no_inline_task*/
    longint unsigned value;
    host.read_round(value);
    round = longint'(value);
  endtask

  // closed_loop adds the back-end model behind the channel models
  task automatic run_bench(string default_test, longint default_cycles, bit closed_loop);
    if (!$value$plusargs("test=%s", test_name)) test_name = default_test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = default_cycles;
    void'($value$plusargs("progress=%d", progress_interval));
    $display("test %s seed %0d", test_name, seed);
    rng = new(64'(seed));
    gen = new(64'(seed) * 7919 + 17);
    u_rf.gen = gen;
    host = new(axil, rng);
    sb = new();
    if (closed_loop) begin
      be_cfg = new();
      be = new(be_cfg);
      foreach (models[chan]) begin
        models[chan] = new(chan);
        be.attach(chan, models[chan]);
      end
    end

    // A falling edge at time zero resets the synchronizers before the first clock edge. A core
    // synchronizer that starts low gives the entry registers behind it no edge, so the units are
    // reset only on the first core clock edge, and the assertions stay off until then.
    $assertoff;
    rst_core_n = 1'b1;
    rst_sample_n = 1'b1;
    #1ps;
    rst_core_n = 1'b0;
    rst_sample_n = 1'b0;
    fork
      begin
        @(posedge clk_core);
        #1ps;
        $asserton;
      end
      background_check();
    join_none
    run_test();

    collect();
    if (sb.errors > 0 && errors == 0) first_error = sb.first_error;
    errors += sb.errors;
    errors += mon_errors + u_mem.errors;
    if (host.timeouts > 0) begin
      if (first_error == "") first_error = $sformatf("no AXI4-Lite answer to the %s", host.first_timeout);
      errors += host.timeouts;
    end
    $display("checked: %0d dumps, %0d entries, %0d latches, %0d write-backs, %0d ring streams",
             sb.dumps_checked, sb.entries_checked, sb.latches_checked, sb.wbs_checked,
             streams_checked);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      fail_now($sformatf("%0d errors, first: %s", errors,
                         first_error == "" ? "monitor or memory check" : first_error));
    end
  endtask
