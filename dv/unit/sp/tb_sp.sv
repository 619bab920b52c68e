module tb_sp;
  import hwk_pkg::*;

  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned CoreHalf = 500;
  localparam int unsigned AlignSamples = 4;
  localparam int unsigned NumBins = 64;

  logic clk_core = 1'b0;
  logic clk_sample = 1'b0;
  logic rst_core_n;
  logic rst_sample_n;
  int unsigned core_half = CoreHalf;
  int unsigned sample_half = 4 * CoreHalf;
  int unsigned seed;
  longint unsigned cycle;

  always #(core_half) clk_core = ~clk_core;
  always #(sample_half) clk_sample = ~clk_sample;

  function automatic void fail(string msg);
    $display("TEST FAILED %s (core cycle %0d)", msg, cycle);
    $fatal(1, "%s", msg);
  endfunction

  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
  end

  // dut
  logic          [3:0] l1_i;
  logic          [3:0] l1_q;
  logic          [3:0] l2_i;
  logic          [3:0] l2_q;
  sample_index_t       sample_index;
  logic                stream_valid;
  band_pair_t          stream;
  logic                ring_req_valid;
  logic                ring_req_ready;
  ring_req_t           ring_req;
  logic                ring_valid;
  sample_duo_t         ring_data;
  logic                sample_loss;
  logic                irq_sample_loss;
  logic                irq_fifo_overflow;
  reg_req_t            reg_req;
  reg_rsp_t            reg_rsp;

  hwk_sp_top u_dut (
      .clk_sample_i       (clk_sample),
      .rst_sample_ni      (rst_sample_n),
      .l1_i_i             (l1_i),
      .l1_q_i             (l1_q),
      .l2_i_i             (l2_i),
      .l2_q_i             (l2_q),
      .clk_core_i         (clk_core),
      .rst_core_ni        (rst_core_n),
      .sample_index_o     (sample_index),
      .stream_valid_o     (stream_valid),
      .stream_o           (stream),
      .ring_req_valid_i   (ring_req_valid),
      .ring_req_ready_o   (ring_req_ready),
      .ring_req_i         (ring_req),
      .ring_valid_o       (ring_valid),
      .ring_data_o        (ring_data),
      .sample_loss_o      (sample_loss),
      .irq_sample_loss_o  (irq_sample_loss),
      .irq_fifo_overflow_o(irq_fifo_overflow),
      .reg_req_i          (reg_req),
      .reg_rsp_o          (reg_rsp)
  );

  // reference model of the driven samples, the written sequence and the ring

  class sp_model;
    band_pair_t  driven       [$];
    int unsigned written_k    [$];
    band_pair_t  pending      [$];
    int unsigned next_k;
    bit          aligned;
    bit          first;
    int unsigned search_from;
    int unsigned gaps_allowed;
    bit          gaps_free;
    int unsigned gaps_seen;

    function void core_reset();
      written_k.delete();
      pending.delete();
      aligned = 1'b0;
      first = 1'b1;
      search_from = driven.size();
    endfunction

    function band_pair_t sample (longint unsigned index);
      return driven[written_k[index]];
    endfunction

    function int unsigned written();
      return written_k.size() + pending.size();
    endfunction

    // every written pair is the next driven pair, or starts a gap the bench allowed
    function void write(band_pair_t pair);
      if (aligned && driven[next_k] == pair) begin
        written_k.push_back(next_k);
        next_k++;
        return;
      end
      // while drops are expected, runs can be a single sample long
      if (aligned && gaps_free) begin
        for (int unsigned k = next_k + 1; k < driven.size(); k++) begin
          if (driven[k] == pair) begin
            written_k.push_back(k);
            next_k = k + 1;
            gaps_seen++;
            return;
          end
        end
      end
      pending.push_back(pair);
      aligned = 1'b0;
      if (pending.size() < AlignSamples) return;
      for (
          int unsigned k = first ? search_from : next_k; k + AlignSamples <= driven.size(); k++
      ) begin
        bit match = 1'b1;
        for (int unsigned n = 0; n < AlignSamples; n++) begin
          if (driven[k+n] != pending[n]) match = 1'b0;
        end
        if (match) begin
          if (!first) begin
            if (!gaps_free && gaps_allowed == 0)
              fail($sformatf("samples %0d to %0d were lost without cause", next_k, k - 1));
            if (gaps_allowed > 0) gaps_allowed--;
            gaps_seen++;
          end
          for (int unsigned n = 0; n < AlignSamples; n++) written_k.push_back(k + n);
          next_k = k + AlignSamples;
          pending.delete();
          aligned = 1'b1;
          first   = 1'b0;
          return;
        end
      end
      fail($sformatf("written pair at index %0d matches no driven sample", written_k.size()));
    endfunction

    // histogram of indices [start, start + count)
    function void histogram(longint unsigned start, int unsigned count,
                            output int unsigned counts[NumBins]);
      foreach (counts[b]) counts[b] = 0;
      for (longint unsigned s = start; s < start + count; s++) begin
        band_pair_t p = sample (s);
        counts[{1'b0, 1'b0, ~p.l1.i[3], p.l1.i[2:0]}]++;
        counts[{1'b0, 1'b1, ~p.l1.q[3], p.l1.q[2:0]}]++;
        counts[{1'b1, 1'b0, ~p.l2.i[3], p.l2.i[2:0]}]++;
        counts[{1'b1, 1'b1, ~p.l2.q[3], p.l2.q[2:0]}]++;
      end
    endfunction
  endclass

  sp_model model = new();

  // sample source
  always @(negedge clk_sample) begin
    band_pair_t pair;
    pair = band_pair_t'($urandom);
    {l1_i, l1_q} = pair.l1;
    {l2_i, l2_q} = pair.l2;
    model.driven.push_back(pair);
  end

  // written pairs, observed where they leave the fifos
  int unsigned core_resets = 0;
  longint unsigned index_base = 0;
  int unsigned loss_pulses = 0;
  int unsigned overflow_pulses = 0;

  always @(negedge rst_core_n) begin
    core_resets++;
    model.core_reset();
  end

  bit core_reset_held = 1'b0;

  always @(posedge clk_core) begin
    core_reset_held <= !rst_core_n;
    if (rst_core_n) begin
      if (u_dut.pair_valid) model.write(u_dut.pair);
      if (sample_index > index_base + 64'(model.written()) || index_base + 64'(model.written()) > sample_index + 3) begin
        fail($sformatf(
             "sample_index %0d with %0d samples written from %0d",
             sample_index,
             model.written(),
             index_base
             ));
      end
      if (irq_sample_loss) loss_pulses++;
      if (irq_fifo_overflow) overflow_pulses++;
      if (irq_sample_loss && !sample_loss) fail("sample-loss pulse without the flag");
    end else if (core_reset_held && (sample_index != 0 || ring_valid || ring_req_ready || sample_loss || irq_sample_loss || irq_fifo_overflow || reg_rsp.ready)) begin
      fail($sformatf(
           "outputs active during core reset: %0d %b %b %b %b %b %b",
           sample_index,
           ring_valid,
           ring_req_ready,
           sample_loss,
           irq_sample_loss,
           irq_fifo_overflow,
           reg_rsp.ready
           ));
    end
  end

  // pair stream: the pair written one cycle earlier, with its own index
  longint unsigned stream_pairs = 0;
  logic            written_valid_q = 1'b0;
  band_pair_t      written_pair_q;

  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      stream_pairs <= 0;
      if (stream_valid) fail("stream pair during core reset");
    end else if (written_valid_q != stream_valid) begin
      fail("stream pair missing or extra");
    end else if (stream_valid) begin
      if (stream != written_pair_q) fail("stream pair differs from the written pair");
      if (sample_index != index_base + stream_pairs) begin
        fail($sformatf("stream pair %0d presented with index %0d", stream_pairs, sample_index));
      end
      stream_pairs <= stream_pairs + 1;
    end
    written_valid_q <= rst_core_n && u_dut.pair_valid;
    written_pair_q  <= u_dut.pair;
  end

  // ring reader standing in for the correlator

  typedef struct {
    band_e           band;
    longint unsigned block;
    longint unsigned accepted;
  } stream_t;

  stream_t         streams             [$];
  longint unsigned next_block;
  bit              check_gaps = 1'b1;
  bit              reader_on = 1'b0;
  int unsigned     streams_checked = 0;
  int unsigned     beat;
  longint unsigned last_beat_cycle;

  initial begin
    ring_req_valid = 1'b0;
    ring_req = '0;
    forever begin
      int unsigned epoch;
      band_e first_band;
      @(posedge clk_core);
      epoch = core_resets;
      if (!reader_on || !rst_core_n) continue;
      if (sample_index < 256 * (next_block + 1) || index_base + 64'(model.written_k.size()) < 256 * (next_block + 1))
        continue;
      first_band = band_e'($urandom_range(0, 1));
      for (int n = 0; n < 2; n++) begin
        stream_t s;
        s.band  = (n == 0) ? first_band : band_e'(!first_band);
        s.block = next_block;
        repeat ($urandom_range(0, 2)) @(negedge clk_core);
        if (epoch != core_resets) break;
        @(negedge clk_core);
        ring_req_valid = 1'b1;
        ring_req = '{band: s.band, ring_block: ring_block_t'(s.block)};
        while (!(ring_req_ready && rst_core_n) && epoch == core_resets) @(negedge clk_core);
        @(negedge clk_core);
        ring_req_valid = 1'b0;
        if (epoch != core_resets) break;
        s.accepted = cycle;
        streams.push_back(s);
      end
      if (epoch == core_resets) next_block++;
    end
  end

  always @(negedge rst_core_n) begin
    streams.delete();
    next_block = 0;
    index_base = 0;
    beat = 0;
  end

  // every beat against the model, with no gap inside a stream at full rate
  always @(posedge clk_core) begin
    if (rst_core_n && ring_valid) begin
      stream_t s;
      longint unsigned index;
      band_pair_t first;
      band_pair_t second;
      if (streams.size() == 0) fail("ring beat without a request");
      s = streams[0];
      index = 256 * s.block + 2 * beat;
      first = model.sample(index - index_base);
      second = model.sample(index + 1 - index_base);
      if (ring_data.first != ((s.band == BandL1) ? first.l1 : first.l2) ||
          ring_data.second != ((s.band == BandL1) ? second.l1 : second.l2)) begin
        fail($sformatf(
             "block %0d band %0d beat %0d is %h, model %h %h",
             s.block,
             s.band,
             beat,
             ring_data,
             (s.band == BandL1) ? second.l1 : second.l2,
             (s.band == BandL1) ? first.l1 : first.l2
             ));
      end
      if (check_gaps && beat > 0 && last_beat_cycle + 1 != cycle)
        fail($sformatf("gap inside the stream of block %0d", s.block));
      if (check_gaps && beat == 0 && streams_checked > 0 && s.accepted + 20 < last_beat_cycle && last_beat_cycle + 1 != cycle) begin
        fail($sformatf("gap seq_before the stream of block %0d, requested early", s.block));
      end
      last_beat_cycle = cycle;
      beat++;
      if (beat == VisitBeats) begin
        void'(streams.pop_front());
        beat = 0;
        streams_checked++;
      end
    end
  end

  // register access on the local bus

  task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk_core);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: data, wstrb: 4'hF};
    @(negedge clk_core);
    reg_req = '0;
    while (!reg_rsp.ready) @(negedge clk_core);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic reg_expect(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [31:0] expected, input bit expected_error);
    logic [31:0] rdata;
    bit error;
    reg_access(write, addr, data, rdata, error);
    if (error != expected_error || (!write && rdata != expected)) begin
      fail($sformatf(
           "%s 0x%04h gave 0x%08h error %b, expected 0x%08h error %b",
           write ? "write" : "read",
           addr,
           rdata,
           error,
           expected,
           expected_error
           ));
    end
  endtask

  // phases

  task automatic set_ratio(int unsigned ratio);
    sample_half = ratio * CoreHalf + $urandom_range(0, CoreHalf - 1);
  endtask

  task automatic wait_blocks(int unsigned blocks);
    longint unsigned target = next_block + blocks;
    while (next_block < target || streams.size() != 0) @(posedge clk_core);
  endtask

  task automatic check_reset_values();
    reg_expect(1'b0, 16'h0400, 0, 0, 1'b0);
    reg_expect(1'b0, 16'h0404, 0, 16368, 1'b0);
    reg_expect(1'b0, 16'h0408, 0, 0, 1'b0);
    reg_expect(1'b0, 16'h040C, 0, 0, 1'b0);
    for (int b = 0; b < NumBins; b += 9) reg_expect(1'b0, 16'(16'h0500 + 4 * b), 0, 0, 1'b0);
  endtask

  task automatic check_register_rules();
    int unsigned window;
    window = $urandom_range(16, 1 << 24);
    reg_expect(1'b1, 16'h0404, 15, 0, 1'b1);
    reg_expect(1'b1, 16'h0404, (1 << 24) + 1, 0, 1'b1);
    reg_expect(1'b1, 16'h0404, 32'hFFFF_FFFF, 0, 1'b1);
    reg_expect(1'b0, 16'h0404, 0, 16368, 1'b0);
    reg_expect(1'b1, 16'h0404, window, 0, 1'b0);
    reg_expect(1'b0, 16'h0404, 0, window, 1'b0);
    reg_expect(1'b1, 16'h0404, 16, 0, 1'b0);
    reg_expect(1'b1, 16'h0404, 1 << 24, 0, 1'b0);
    reg_expect(1'b0, 16'h0404, 0, 1 << 24, 1'b0);
    reg_expect(1'b1, 16'h040C, 5, 0, 1'b1);
    reg_expect(1'b1, 16'h0500, 5, 0, 1'b1);
    reg_expect(1'b1, 16'h05FC, 5, 0, 1'b1);
    for (int n = 0; n < 20; n++) begin
      logic [15:0] addr;
      addr = 16'h0410 + 16'(4 * $urandom_range(0, 59));
      reg_expect($urandom_range(0, 1), addr, $urandom, 0, 1'b1);
    end
  endtask

  // window of samples counted after an enable, then a change of HIST_WINDOW
  task automatic check_histograms();
    logic [31:0] rdata;
    bit error;
    int unsigned window;
    int unsigned next_window;
    longint unsigned enable_low;
    longint unsigned enable_high;
    longint unsigned window_start;
    int unsigned seq;
    bit found;

    window = $urandom_range(300, 700);
    next_window = $urandom_range(300, 700);
    reg_expect(1'b1, 16'h0404, window, 0, 1'b0);
    enable_low = 64'(model.written());
    reg_expect(1'b1, 16'h0408, 1, 0, 1'b0);
    enable_high = 64'(model.written());

    // find where counting began
    wait_seq(1, seq);
    read_view(rdata);
    found = 1'b0;
    for (longint unsigned start = enable_low; start <= enable_high + 2 && !found; start++) begin
      if (view_matches(start, window)) begin
        found = 1'b1;
        window_start = start;
      end
    end
    if (!found) fail("first histogram window matches no start sample");

    // the new length applies from the next window
    reg_expect(1'b1, 16'h0404, next_window, 0, 1'b0);
    wait_seq(seq + 1, seq);
    read_view(rdata);
    window_start += window;
    if (!view_matches(window_start, window)) fail("second histogram window differs from the model");
    wait_seq(seq + 1, seq);
    read_view(rdata);
    window_start += window;
    if (!view_matches(window_start, next_window))
      fail("window after the change differs from the model");
    reg_expect(1'b1, 16'h0408, 0, 0, 1'b0);
    $display("histograms: windows of %0d and %0d samples checked, HIST_SEQ %0d", window,
             next_window, seq);
  endtask

  task automatic wait_seq(input int unsigned at_least, output int unsigned seq);
    logic [31:0] rdata;
    bit error;
    do begin
      repeat (20) @(posedge clk_core);
      reg_access(1'b0, 16'h040C, 0, rdata, error);
    end while (rdata < at_least);
    seq = rdata;
    if (rdata != at_least) fail($sformatf("HIST_SEQ jumped to %0d", rdata));
  endtask

  int unsigned view[NumBins];

  task automatic read_view(output logic [31:0] seq);
    logic [31:0] seq_before;
    logic [31:0] rdata;
    bit error;
    do begin
      reg_access(1'b0, 16'h040C, 0, seq_before, error);
      for (int b = 0; b < NumBins; b++) begin
        reg_access(1'b0, 16'(16'h0500 + 4 * b), 0, rdata, error);
        view[b] = rdata;
      end
      reg_access(1'b0, 16'h040C, 0, seq, error);
    end while (seq != seq_before);
  endtask

  function automatic bit view_matches(longint unsigned start, int unsigned count);
    int unsigned counts[NumBins];
    if (64'(model.written_k.size()) < start + count) return 1'b0;
    model.histogram(start, count, counts);
    foreach (counts[b]) if (counts[b] != view[b]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic sample_reset_alone();
    logic [31:0] rdata;
    bit error;
    int unsigned pulses;
    int unsigned delay;
    int unsigned reset_from;
    int unsigned reset_to;
    reg_expect(1'b1, 16'h0400, 3, 0, 1'b0);
    reg_expect(1'b0, 16'h0400, 0, 0, 1'b0);
    if (sample_loss) fail("sample loss set seq_before the sample reset");
    pulses = loss_pulses;
    model.gaps_allowed = 1;
    repeat ($urandom_range(0, 3)) @(posedge clk_sample);
    // the reset lands between sample clock edges, so the first pair captured after it is known
    delay = $urandom_range(1, 2 * sample_half - 1);
    if (delay == sample_half) delay++;
    #(delay);
    reset_from   = model.driven.size() - (clk_sample ? 0 : 1);
    rst_sample_n = 1'b0;

    // flag within four core cycles, while the reset is still asserted
    fork
      begin
        repeat (4) @(posedge clk_core);
        #1;
        if (!sample_loss) fail("sample loss not set four core cycles after the sample reset");
        if (rst_sample_n) fail("sample reset shorter than the bench intends");
      end
    join_none

    // the specification's shortest sample reset is two sample clocks
    repeat ($urandom_range(3, 40)) @(posedge clk_sample);
    #($urandom_range(1, sample_half));
    rst_sample_n = 1'b1;
    reset_to = model.driven.size();

    // access in the first core cycle after the reset ends
    reg_expect(1'b0, 16'h0400, 0, 2, 1'b0);
    wait_blocks(3);
    foreach (model.written_k[n]) begin
      if (model.written_k[n] >= reset_from && model.written_k[n] < reset_to) begin
        fail($sformatf(
             "pair %0d, captured after the sample reset asserted, was written", model.written_k[n]
             ));
      end
    end
    if (!sample_loss || loss_pulses != pulses + 1)
      fail($sformatf(
           "sample loss %b with %0d pulses after a sample reset", sample_loss, loss_pulses - pulses
           ));
    reg_expect(1'b0, 16'h0400, 0, 2, 1'b0);
    if (model.gaps_allowed != 0) fail("no samples were lost to the sample reset");
    reg_expect(1'b1, 16'h0400, 2, 0, 1'b0);
    reg_expect(1'b0, 16'h0400, 0, 0, 1'b0);
    $display("sample reset: index kept, %0d gaps so far", model.gaps_seen);
  endtask

  task automatic overflow();
    int unsigned pulses;
    int unsigned gaps;
    int unsigned saved;
    reg_expect(1'b1, 16'h0400, 3, 0, 1'b0);
    pulses = overflow_pulses;
    gaps = model.gaps_seen;
    saved = sample_half;
    check_gaps = 1'b0;
    model.gaps_free = 1'b1;
    @(posedge clk_core);
    core_half = 2 * sample_half;
    repeat ($urandom_range(40, 120)) @(posedge clk_sample);
    core_half   = CoreHalf;
    sample_half = saved;
    repeat (200) @(posedge clk_core);
    model.gaps_free = 1'b0;
    wait_blocks(2);
    check_gaps = 1'b1;
    wait_blocks(1);
    if (overflow_pulses == pulses || !sample_loss) fail("overflow not flagged");
    if (overflow_pulses - pulses != model.gaps_seen - gaps) begin
      fail($sformatf(
           "%0d overflow pulses for %0d runs of dropped samples",
           overflow_pulses - pulses,
           model.gaps_seen - gaps
           ));
    end
    reg_expect(1'b0, 16'h0400, 0, 3, 1'b0);
    reg_expect(1'b1, 16'h0400, 1, 0, 1'b0);
    reg_expect(1'b0, 16'h0400, 0, 2, 1'b0);
    reg_expect(1'b1, 16'h0400, 2, 0, 1'b0);
    $display("overflow: %0d pulses, %0d gaps so far", overflow_pulses - pulses, model.gaps_seen);
  endtask

  // a clear and an event in one cycle leave SP_STATUS set
  task automatic status_clear_race();
    reg_expect(1'b1, 16'h0400, 3, 0, 1'b0);
    reg_expect(1'b0, 16'h0400, 0, 0, 1'b0);
    @(negedge clk_core);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: 16'h0400, wdata: 32'h3, wstrb: 4'hF};
    @(negedge clk_core);
    reg_req = '0;
    // the clear acts on the registered request
    force u_dut.loss_event = 1'b1;
    force u_dut.overflow_event = 1'b1;
    @(negedge clk_core);
    release u_dut.loss_event;
    release u_dut.overflow_event;
    @(negedge clk_core);
    reg_expect(1'b0, 16'h0400, 0, 3, 1'b0);
    if (!sample_loss) fail("sample_loss_o clear with SP_STATUS bit 1 set");
    reg_expect(1'b1, 16'h0400, 3, 0, 1'b0);
    reg_expect(1'b0, 16'h0400, 0, 0, 1'b0);
  endtask

  task automatic core_reset_alone();
    @(negedge clk_core);
    #($urandom_range(1, CoreHalf));
    rst_core_n = 1'b0;
    repeat ($urandom_range(1, 30)) @(posedge clk_core);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    check_reset_values();
    wait_blocks(3);
    $display("core reset: index restarted, %0d streams checked", streams_checked);
  endtask

  initial begin
    int unsigned blocks;
    int unsigned sample_resets;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 6;
    if (!$value$plusargs("sample_resets=%d", sample_resets)) sample_resets = 0;
    void'($urandom(seed));
    cycle = 0;
    reg_req = '0;
    rst_core_n = 1'b0;
    rst_sample_n = 1'b0;
    model.core_reset();
    set_ratio($urandom_range(4, 33));
    if ($test$plusargs("ratio4")) sample_half = 4 * CoreHalf;
    $display("seed %0d: sample half period %0d, core half period %0d", seed, sample_half,
             core_half);

    // resets released in random order
    repeat ($urandom_range(2, 6)) @(posedge clk_sample);
    if ($test$plusargs("index_carry")) begin
      // start just below a carry into the high word of the sample index
      @(negedge clk_core);
      rst_core_n = 1'b1;
      repeat (3) @(negedge clk_core);
      index_base = 64'hFFFF_F000;
      next_block = index_base / 256;
      $assertoff(0, u_dut.u_ring);
      force u_dut.u_ring.index_lo_q = 32'hFFFF_F000;
      force u_dut.u_ring.index_lo_out_q = 32'hFFFF_F000;
      @(negedge clk_core);
      release u_dut.u_ring.index_lo_q;
      release u_dut.u_ring.index_lo_out_q;
      repeat (2) @(negedge clk_core);
      $asserton(0, u_dut.u_ring);
      repeat ($urandom_range(1, 4)) @(posedge clk_sample);
      rst_sample_n = 1'b1;
    end else if ($urandom_range(0, 1)) begin
      rst_sample_n = 1'b1;
      repeat ($urandom_range(1, 4)) @(posedge clk_sample);
      @(negedge clk_core);
      rst_core_n = 1'b1;
    end else begin
      @(negedge clk_core);
      rst_core_n = 1'b1;
      repeat ($urandom_range(1, 4)) @(posedge clk_sample);
      rst_sample_n = 1'b1;
    end
    reader_on = 1'b1;
    check_reset_values();
    check_register_rules();
    wait_blocks(blocks);

    check_histograms();
    status_clear_race();
    sample_reset_alone();
    set_ratio($urandom_range(4, 33));
    wait_blocks(2);
    overflow();
    core_reset_alone();
    set_ratio($urandom_range(4, 12));
    sample_reset_alone();

    // more sample resets, each at its own clock ratio
    for (int n = 0; n < sample_resets; n++) begin
      set_ratio($urandom_range(4, 33));
      wait_blocks(1);
      sample_reset_alone();
    end

    $display("TEST PASSED tb_sp seed %0d: %0d streams checked, %0d gaps", seed, streams_checked,
             model.gaps_seen);
    $finish;
  end

endmodule
