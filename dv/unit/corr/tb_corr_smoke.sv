module tb_corr_smoke;

  import hwk_pkg::*;
  import hwk_model_code_pkg::*;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam longint Two32 = 64'h1_0000_0000;
  localparam logic [26:0] GpsPoly = 27'o0445112474;

  logic        clk;
  logic        rst_n = 1'b1;

  logic        visit_valid;
  logic        visit_ready;
  visit_t      visit;
  logic        ring_req_valid;
  logic        ring_req_ready;
  ring_req_t   ring_req;
  logic        ring_valid;
  sample_duo_t ring_data;
  logic        wb_valid;
  logic        wb_ready;
  writeback_t  wb;
  logic        be_valid;
  logic        be_ready;
  be_entry_t   be_entry;
  acc_t        be_acc;
  logic        latch_valid;
  latch_t      latch;
  lfsr_state_t [LfsrW-1:0] jump_rows;

  // one CM period of the polynomial, row r gives bit r of the state after it
  initial begin
    logic [26:0] column;
    for (int j = 0; j < LfsrW; j++) begin
      column = 27'(1) << j;
      repeat (CmLength) column = (column >> 1) ^ (column[0] ? GpsPoly : 27'd0);
      for (int r = 0; r < LfsrW; r++) jump_rows[r][j] = column[r];
    end
  end

  hwk_corr_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .lfsr_poly_i     (GpsPoly),
      .jump_row_i      (jump_rows),
      .visit_valid_i   (visit_valid),
      .visit_ready_o   (visit_ready),
      .visit_i         (visit),
      .ring_req_valid_o(ring_req_valid),
      .ring_req_ready_i(ring_req_ready),
      .ring_req_o      (ring_req),
      .ring_valid_i    (ring_valid),
      .ring_data_i     (ring_data),
      .wb_valid_o      (wb_valid),
      .wb_ready_i      (wb_ready),
      .wb_o            (wb),
      .be_valid_o      (be_valid),
      .be_ready_i      (be_ready),
      .be_entry_o      (be_entry),
      .be_acc_o        (be_acc),
      .latch_valid_o   (latch_valid),
      .latch_o         (latch)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // run settings
  int unsigned        seed;
  string              test;
  int unsigned        stall_pct;
  int unsigned        gap_pct;
  bit                 be_hold;
  int unsigned        errors;
  longint             cycle;

  // code tables from the generator equations
  bit                 ca_code        [    38] [1023];
  bit                 cm_code        [ 10230];
  bit                 cl_code        [767250];
  logic        [26:0] cm_reset_state;
  logic        [26:0] cl_reset_state;

  function automatic void build_ca();
    for (int prn = 1; prn <= 37; prn++) ca_chips(prn, ca_code[prn]);
  endfunction

  function automatic logic [26:0] lfsr_next(logic [26:0] s);
    return (s >> 1) ^ (s[0] ? GpsPoly : 27'd0);
  endfunction

  function automatic void build_l2(logic [26:0] cm_reset, logic [26:0] cl_reset);
    logic [26:0] s;
    s = cm_reset;
    for (int k = 0; k < 10230; k++) begin
      cm_code[k] = s[0];
      s = lfsr_next(s);
    end
    s = cl_reset;
    for (int k = 0; k < 767250; k++) begin
      cl_code[k] = s[0];
      s = lfsr_next(s);
    end
  endfunction

  function automatic logic [26:0] cm_state_at(int chip);
    logic [26:0] s = cm_reset_state;
    for (int k = 0; k < chip; k++) s = lfsr_next(s);
    return s;
  endfunction

  function automatic logic [26:0] cl_state_at(int chip);
    logic [26:0] s = cl_reset_state;
    for (int k = 0; k < chip; k++) s = lfsr_next(s);
    return s;
  endfunction

  // samples: a hash of band and sample index, or a constant
  function automatic sample_t sample_at(int band, longint s);
    logic [63:0] h;
    if (test == "const") begin
      return '{i: 4'sd3, q: -4'sd2};
    end
    h = s * 64'h9E37_79B9_7F4A_7C15 + 64'(band) * 64'hBF58_476D_1CE4_E5B9 + 64'(seed);
    h = h ^ (h >> 31);
    h = h * 64'h94D0_49BB_1331_11EB;
    h = h ^ (h >> 29);
    return '{i: h[3:0], q: h[11:8]};
  endfunction

  function automatic int table_cos(int k);
    return int'($floor(127.0 * $cos(2.0 * 3.14159265358979323846 * k / 256.0) + 0.5));
  endfunction

  function automatic int table_sin(int k);
    return int'($floor(127.0 * $sin(2.0 * 3.14159265358979323846 * k / 256.0) + 0.5));
  endfunction

  function automatic logic [7:0] rev8(logic [7:0] v);
    logic [7:0] r;
    for (int k = 0; k < 8; k++) r[k] = v[7-k];
    return r;
  endfunction

  function automatic longint mod_floor(longint a, longint b);
    longint r = a % b;
    return (r < 0) ? r + b : r;
  endfunction

  function automatic longint div_floor(longint a, longint b);
    return (a - mod_floor(a, b)) / b;
  endfunction

  // channel model written from the replica definition
  class channel_model;
    int                 chan;
    ctl_ctx_t           ctl;
    longint             block_start;
    longint             length;
    int                 periods;
    logic        [63:0] carr;
    int                 rem;
    logic        [31:0] code_frac;
    int                 code_chip;
    int                 code_period;
    longint             chip_unwrapped;
    int                 period_base;
    bit                 epoch_next;
    bit                 fresh;
    logic signed [31:0] acc            [5][2][2];

    function new(int chan_in, ctl_ctx_t ctl_in, longint start, logic [63:0] carr_in,
                 logic [31:0] frac_in, int chip_in, int period_in);
      chan = chan_in;
      ctl = ctl_in;
      block_start = start;
      length = (chan >= 20) ? 20460 : 1023;
      periods = (chan >= 20) ? 75 : 20;
      carr = carr_in;
      rem = 0;
      code_frac = frac_in;
      code_chip = chip_in;
      code_period = period_in;
      chip_unwrapped = chip_in;
      period_base = period_in;
      fresh = 1;
      foreach (acc[a, s, c]) acc[a][s][c] = 0;
    endfunction

    function automatic nco_rates_t rates_for(longint block);
      if (ctl.pend_valid && block_at_or_after(block_tag_t'(block), ctl.pend_block)) begin
        return ctl.pend;
      end
      return ctl.cur;
    endfunction

    function automatic longint dither(longint m);
      longint g = mod_floor(m, length);
      if (chan >= 20) g = g >> 1;
      return (2 * longint'(rev8(8'(g))) - 255) * (64'sd1 <<< 19);
    endfunction

    function automatic longint arm_chip(longint phase);
      longint m0 = div_floor(phase, Two32);
      if ((m0 + 1) * Two32 - dither(m0 + 1) <= phase) return m0 + 1;
      if (m0 * Two32 - dither(m0) <= phase) return m0;
      return m0 - 1;
    endfunction

    function automatic bit chip_value(longint m, output bit slot);
      longint idx = mod_floor(m, length);
      if (chan < 20) begin
        slot = 0;
        return ca_code[ctl.prn][idx];
      end
      slot = idx[0];
      if (!idx[0]) return cm_code[idx>>1];
      begin
        longint p = mod_floor(period_base + div_floor(m, length), 75);
        return cl_code[p*10230+(idx>>1)];
      end
    endfunction

    // search generators: loads by unwrapped period, stepped on demand
    logic [26:0] load_state [4][longint];
    logic [26:0] cache_state[4][longint];
    int          cache_index[4][longint];
    bit   [ 3:0] unclean;

    function automatic bit searching();
      return ctl.mode == ModeClSearch || ctl.mode == ModeClVerify;
    endfunction

    function automatic bit search_value(int k, longint m);
      longint idx = mod_floor(m, length);
      longint period = div_floor(m, length);
      int index = int'(idx >> 1);
      if (!load_state[k].exists(period)) begin
        unclean[k] = 1;
        return 0;
      end
      if (!cache_state[k].exists(period) || cache_index[k][period] > index) begin
        cache_state[k][period] = load_state[k][period];
        cache_index[k][period] = 0;
      end
      while (cache_index[k][period] < index) begin
        cache_state[k][period] = lfsr_next(cache_state[k][period]);
        cache_index[k][period]++;
      end
      return cache_state[k][period][0];
    endfunction

    function automatic nco_state_t nco_now();
      nco_state_t n;
      n.carr_int = carr[63:32];
      n.carr_frac = carr[31:0];
      n.aid_rem = aid_rem_t'(rem);
      n.code_period = period_count_t'(code_period);
      n.code_chip = chip_count_t'(code_chip);
      n.code_frac = code_frac;
      return n;
    endfunction
  endclass

  typedef struct {
    be_entry_t entry;
    acc_t      acc;
    bit [3:0]  unclean;
    bit        search;
  } expected_entry_t;

  bit              [3:0] expected_wb_unclean[$];

  expected_entry_t       expected_entries   [$];
  writeback_t            expected_wb        [$];
  latch_t                expected_latches   [$];
  longint                ring_blocks        [$];
  int                    ring_bands         [$];

  function automatic acc_t pack_acc(channel_model m);
    acc_t a;
    for (int arm = 0; arm < 5; arm++) begin
      for (int s = 0; s < 2; s++) begin
        a[arm][s].i = m.acc[arm][s][0];
        a[arm][s].q = m.acc[arm][s][1];
      end
    end
    return a;
  endfunction

  // one block of one channel, sample by sample
  function automatic void model_block(channel_model m, longint block, logic epoch_valid,
                                      offset_t epoch_offset, logic snap_valid, offset_t snap_offset,
                                      output bit dumped);
    nco_rates_t rates = m.rates_for(block);
    int n_len;
    logic signed [31:0] r_eff;
    longint offsets[5];
    expected_entry_t dump_item;
    bit have_dump = 0;
    dumped = 0;
    case (rates.int_len)
      2, 4, 5, 10, 20: n_len = rates.int_len;
      default: n_len = 1;
    endcase
    r_eff = rates.carr_rate + (rates.aid_en ? rates.aid_q : 0);
    if (m.ctl.step.valid && m.ctl.step.block == block_tag_t'(block)) begin
      m.carr = m.carr + {{32{m.ctl.step.carr_step[31]}}, m.ctl.step.carr_step};
      m.code_period = (m.code_period + m.ctl.step.period_adj) % m.periods;
    end
    if (m.fresh) begin
      m.epoch_next = 0;
      m.fresh = 0;
    end
    offsets[0] = longint'(m.ctl.very_early_spacing) <<< 22;
    offsets[1] = longint'(m.ctl.early_spacing) <<< 22;
    offsets[2] = 0;
    offsets[3] = -offsets[1];
    offsets[4] = -offsets[0];
    for (int n = 0; n < 256; n++) begin
      longint s = block * 256 + n;
      sample_t x = sample_at(m.chan >= 20, s);
      int xi = 2 * int'(x.i) + 1;
      int xq = 2 * int'(x.q) + 1;
      logic [31:0] dithered = m.carr[31:0] + (32'(rev8(8'(n))) << 16);
      int k = int'(dithered[31:24]);
      int yi = xi * table_cos(k) + xq * table_sin(k);
      int yq = xq * table_cos(k) - xi * table_sin(k);
      longint prompt_phase = m.chip_unwrapped * Two32 + longint'(m.code_frac);

      // events at s
      if (m.epoch_next) begin
        if (m.chan >= 20 || (m.code_period % n_len) == 0) begin
          dump_item.entry = '{
              kind: EntryDump,
              chan: channel_t'(m.chan),
              gen: m.ctl.gen,
              block: block_t'(block),
              offset: offset_t'(n),
              period: period_count_t'(m.code_period)
          };
          dump_item.acc = pack_acc(m);
          have_dump = 1;
          dumped = 1;
          foreach (m.acc[a, sl, c]) m.acc[a][sl][c] = 0;
          dump_item.unclean = m.unclean;
          dump_item.search = m.searching();
          m.unclean = '0;
        end
        if (m.searching() && m.ctl.cl_load.period == period_count_t'(m.code_period)) begin
          for (int k = 0; k < 4; k++) begin
            if (m.ctl.cl_load.valid[k]) begin
              m.load_state[k][div_floor(m.chip_unwrapped, m.length)] = m.ctl.cl_load.state[k];
            end
          end
        end
      end
      for (int kind = 0; kind < 2; kind++) begin
        if ((kind == 0 && epoch_valid && epoch_offset == n) ||
            (kind == 1 && snap_valid && snap_offset == n && m.chan < 20)) begin
          latch_t l;
          l.kind = (kind == 0) ? LatchEpoch : LatchSnapshot;
          l.chan = channel_t'(m.chan);
          l.gen = m.ctl.gen;
          l.sample = sample_index_t'(s);
          l.nco = m.nco_now();
          l.rates = rates;
          expected_latches.push_back(l);
        end
      end

      // arms
      for (int a = 0; a < 5; a++) begin
        bit slot;
        bit value;
        longint chip;
        int sign;
        if (m.searching() && a != 2) begin
          chip  = m.arm_chip(prompt_phase);
          value = m.chip_value(chip, slot);
          if (slot) value = m.search_value((a < 2) ? a : a - 1, chip);
        end else begin
          chip  = m.arm_chip(prompt_phase + offsets[a]);
          value = m.chip_value(chip, slot);
        end
        sign = value ? -1 : 1;
        m.acc[a][slot][0] += sign * yi;
        m.acc[a][slot][1] += sign * yq;
      end

      // increments
      begin
        int carry = 0;
        longint frac_sum;
        if (rates.aid_en) begin
          int t = m.rem + int'(rates.aid_r);
          carry = (t >= 77);
          m.rem = carry ? t - 77 : t;
        end
        m.carr = m.carr + {{32{r_eff[31]}}, r_eff} + 64'(carry);
        frac_sum = longint'(m.code_frac) + longint'(rates.code_rate);
        m.code_frac = frac_sum[31:0];
        m.epoch_next = 0;
        if (frac_sum >= Two32) begin
          m.chip_unwrapped++;
          m.code_chip++;
          if (m.code_chip == m.length) begin
            m.code_chip   = 0;
            m.code_period = (m.code_period + 1) % m.periods;
            m.epoch_next  = 1;
          end
        end
      end
    end

    // entries in sample order
    if (have_dump && (!epoch_valid || dump_item.entry.offset <= epoch_offset)) begin
      expected_entries.push_back(dump_item);
      have_dump = 0;
    end
    if (epoch_valid) begin
      expected_entry_t e;
      e.entry = '{
          kind: EntryEpoch,
          chan: channel_t'(m.chan),
          gen: m.ctl.gen,
          block: block_t'(block),
          offset: epoch_offset,
          period: '0
      };
      e.acc = '0;
      expected_entries.push_back(e);
    end
    if (have_dump) expected_entries.push_back(dump_item);
  endfunction

  // scheduler side
  channel_model         models       [40];
  dyn_ctx_t             contexts     [40];
  bit                   context_ready[40];
  int                   visits_sent;
  int                   wb_seen;
  int                   entries_seen;
  int                   latches_seen;
  int                   clean_dumps;
  logic         [255:0] dump_offsets;

  task automatic send_visit(int chan, longint block, logic epoch_valid, offset_t epoch_offset,
                            logic snap_valid, offset_t snap_offset);
    visit_t v;
    bit dumped;
    writeback_t w;
    channel_model m = models[chan];
    if (verbose) $display("send %0d %0d ready %0d", chan, block, context_ready[chan]);
    while (!context_ready[chan]) @(posedge clk);
    v = '0;
    v.chan = channel_t'(chan);
    v.block = block_t'(block);
    v.epoch_valid = epoch_valid;
    v.epoch_offset = epoch_offset;
    v.snap_valid = snap_valid;
    v.snap_offset = snap_offset;
    if (m.searching()) begin
      m.ctl.cl_load.valid = (m.ctl.mode == ModeClVerify) ? 4'b0001 : 4'b1111;
      m.ctl.cl_load.period = period_count_t'(m.epoch_next ? m.code_period :
                                             (m.code_period + 1) % 75);
      foreach (m.ctl.cl_load.state[k])
      m.ctl.cl_load.state[k] = 27'($urandom_range(1, 32'h7ff_ffff));
    end
    v.ctl = m.ctl;
    v.dyn = contexts[chan];
    model_block(m, block, epoch_valid, epoch_offset, snap_valid, snap_offset, dumped);
    w = '0;
    w.chan = channel_t'(chan);
    w.gen = m.ctl.gen;
    w.block = block_t'(block);
    w.dumped = dumped;
    w.dyn.nco = m.nco_now();
    w.dyn.acc = pack_acc(m);
    expected_wb.push_back(w);
    expected_wb_unclean.push_back(m.unclean);
    ring_blocks.push_back(block);
    ring_bands.push_back(chan >= 20);
    context_ready[chan] = 0;
    offer_visit(v);
    visits_sent++;
  endtask

  // drive on the falling edge, so ready is stable when it is sampled
  task automatic offer_visit(visit_t v);
    bit taken;
    @(negedge clk);
    visit_valid = 1'b1;
    visit = v;
    do begin
      taken = visit_ready;
      @(negedge clk);
    end while (!taken);
    visit_valid = 1'b0;
  endtask

  task automatic send_marker(longint block);
    visit_t v;
    expected_entry_t e;
    v = '0;
    v.marker = 1'b1;
    v.block = block_t'(block);
    e.entry = '{
        kind: EntryMarker,
        chan: '0,
        gen: '0,
        block: block_t'(block),
        offset: '0,
        period: '0
    };
    e.acc = '0;
    expected_entries.push_back(e);
    offer_visit(v);
  endtask

  function automatic void install(int chan, ctl_ctx_t ctl, longint start, logic [63:0] carr,
                                  logic [31:0] frac, int chip, int period);
    dyn_ctx_t d;
    channel_model m;
    m = new(chan, ctl, start, carr, frac, chip, period);
    models[chan] = m;
    d = '0;
    d.fresh = 1'b1;
    d.nco = m.nco_now();
    if (chan < 20) begin
      d.code_gen[19:0] = ca_state_at(chip);
    end else begin
      d.code_gen[26:0]  = cm_state_at(chip / 2);
      d.code_gen[53:27] = cl_state_at(period * 10230 + chip / 2);
    end
    contexts[chan] = d;
    context_ready[chan] = 1;
  endfunction

  function automatic ctl_ctx_t make_ctl(int chan, int prn, int int_len, logic signed [31:0] rate,
                                        logic [31:0] code_rate);
    ctl_ctx_t c = '0;
    c.gen = generation_t'($urandom_range(0, 255));
    c.mode = (chan >= 20) ? ModeCm : ModeCa;
    c.prn = 6'(prn);
    c.early_spacing = spacing_t'($urandom_range(0, 2048));
    c.very_early_spacing = spacing_t'($urandom_range(0, 2048));
    c.cur.carr_rate = rate;
    c.cur.code_rate = code_rate;
    c.cur.int_len = int_len_t'(int_len);
    c.cm_reset = cm_reset_state;
    c.cl_reset = cl_reset_state;
    return c;
  endfunction

  // ring stream: one request is taken while the previous stream runs
  longint stream_blocks[$];
  int     stream_bands [$];
  longint stream_times [$];

  initial begin
    ring_req_ready = 1'b0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      ring_req_ready = stream_blocks.size() < 2;
      if (ring_req_valid && ring_req_ready) begin
        longint block;
        int band;
        if (ring_blocks.size() == 0) begin
          $display("TEST FAILED ring request without a visit");
          $fatal(1);
        end
        block = ring_blocks.pop_front();
        band  = ring_bands.pop_front();
        if (ring_req.ring_block != ring_block_t'(block) || int'(ring_req.band) != band) begin
          $display("TEST FAILED ring request %0d/%0d, expected %0d/%0d", ring_req.band,
                   ring_req.ring_block, band, block % 128);
          $fatal(1);
        end
        stream_blocks.push_back(block);
        stream_bands.push_back(band);
        stream_times.push_back(cycle);
      end
    end
  end

  initial begin
    ring_valid = 1'b0;
    ring_data  = '0;
    wait (rst_n);
    @(negedge clk);
    forever begin
      if (stream_blocks.size() == 0 || stream_times[0] + 2 > cycle) begin
        ring_valid = 1'b0;
        @(negedge clk);
      end else begin
        longint block;
        int band;
        block = stream_blocks[0];
        band  = stream_bands[0];
        for (int beat = 0; beat < 128; beat++) begin
          while ($urandom_range(
              0, 99
          ) < gap_pct) begin
            ring_valid = 1'b0;
            @(negedge clk);
          end
          ring_valid = 1'b1;
          ring_data.first = sample_at(band, block * 256 + 2 * beat);
          ring_data.second = sample_at(band, block * 256 + 2 * beat + 1);
          @(negedge clk);
        end
        ring_valid = 1'b0;
        if ($urandom_range(0, 99) < gap_pct) @(negedge clk);
        void'(stream_blocks.pop_front());
        void'(stream_bands.pop_front());
        void'(stream_times.pop_front());
      end
    end
  end

  // output checks
  always @(negedge clk) begin
    if (rst_n) begin
      be_ready = ($urandom_range(0, 99) >= stall_pct) && !be_hold;
      wb_ready = ($urandom_range(0, 99) >= stall_pct);
    end
  end

  // cl-slot sums of a search arm are compared only over loaded periods
  function automatic bit acc_match(acc_t got, acc_t expected, bit [3:0] unclean);
    for (int a = 0; a < 5; a++) begin
      for (int s = 0; s < 2; s++) begin
        bit skip = (s == 1) && (a != 2) && unclean[(a<2)?a : a-1];
        if (!skip && got[a][s] !== expected[a][s]) return 0;
      end
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && be_valid && be_ready) begin
      expected_entry_t e;
      if (expected_entries.size() == 0) begin
        $display("TEST FAILED unexpected entry %p", be_entry);
        $fatal(1);
      end
      e = expected_entries.pop_front();
      if (be_entry !== e.entry) begin
        $display("ERROR entry %0d: got %p expected %p", entries_seen, be_entry, e.entry);
        errors++;
      end else if (e.entry.kind == EntryDump && !acc_match(be_acc, e.acc, e.unclean)) begin
        $display("ERROR dump acc at block %0d offset %0d", e.entry.block, e.entry.offset);
        for (int a = 0; a < 5; a++) begin
          for (int s = 0; s < 2; s++) begin
            $display("  arm %0d slot %0d got %0d/%0d expected %0d/%0d", a, s, $signed(
                                                                                  be_acc[a][s].i),
                     $signed(be_acc[a][s].q), $signed(e.acc[a][s].i), $signed(e.acc[a][s].q));
          end
        end
        errors++;
      end
      if (e.entry.kind == EntryDump && e.search && e.unclean != 4'hf) clean_dumps++;
      if (e.entry.kind == EntryDump) dump_offsets[e.entry.offset] = 1'b1;
      entries_seen++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && wb_valid && wb_ready) begin
      writeback_t e;
      bit [3:0] unclean;
      if (expected_wb.size() == 0) begin
        $display("TEST FAILED unexpected write-back");
        $fatal(1);
      end
      e = expected_wb.pop_front();
      unclean = expected_wb_unclean.pop_front();
      if (wb.chan !== e.chan || wb.gen !== e.gen || wb.block !== e.block || wb.dumped !== e.dumped
          || wb.dyn.nco !== e.dyn.nco || !acc_match(
              wb.dyn.acc, e.dyn.acc, unclean
          ) || wb.dyn.fresh !== 1'b0) begin
        $display(
            "ERROR write-back chan %0d block %0d unclean %b: dumped %0d/%0d nco %p expected %p",
            wb.chan, wb.block, unclean, wb.dumped, e.dumped, wb.dyn.nco, e.dyn.nco);
        for (int a = 0; a < 5; a++) begin
          for (int sl = 0; sl < 2; sl++) begin
            $display("  arm %0d slot %0d got %0d/%0d expected %0d/%0d", a, sl,
                     $signed(wb.dyn.acc[a][sl].i), $signed(wb.dyn.acc[a][sl].q),
                     $signed(e.dyn.acc[a][sl].i), $signed(e.dyn.acc[a][sl].q));
          end
        end
        errors++;
      end
      contexts[int'(wb.chan)] = wb.dyn;
      context_ready[int'(wb.chan)] = 1;
      wb_seen++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && latch_valid) begin
      latch_t e;
      if (expected_latches.size() == 0) begin
        $display("TEST FAILED unexpected latch");
        $fatal(1);
      end
      e = expected_latches.pop_front();
      if (latch !== e) begin
        $display("ERROR latch: got %p expected %p", latch, e);
        errors++;
      end
      latches_seen++;
    end
  end

  bit verbose;

  always @(posedge clk) begin
    if (verbose && rst_n) begin
      if (visit_valid && visit_ready)
        $display("%0d visit chan %0d block %0d", cycle, visit.chan, visit.block);
      if (ring_req_valid && ring_req_ready)
        $display("%0d ring request %0d", cycle, ring_req.ring_block);
      if (wb_valid && wb_ready) $display("%0d write-back chan %0d", cycle, wb.chan);
      if (be_valid && be_ready)
        $display(
            "%0d entry kind %0d chan %0d block %0d offset %0d",
            cycle,
            be_entry.kind,
            be_entry.chan,
            be_entry.block,
            be_entry.offset
        );
    end
  end

  // idle cycles between the last beat of a stream and the first beat of the next
  int beats_seen;
  int idle_run;
  int idle_max;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ring_valid) begin
        if (beats_seen % 128 == 0 && beats_seen != 0 && idle_run > idle_max) idle_max = idle_run;
        beats_seen++;
        idle_run = 0;
      end else begin
        idle_run++;
      end
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles) begin
      $display("TEST FAILED watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // scenarios
  task automatic run_rounds(int chans[$], longint first_block, int blocks, bit events);
    for (longint b = first_block; b < first_block + blocks; b++) begin
      logic epoch_valid = events && ($urandom_range(0, 3) == 0);
      offset_t epoch_offset = offset_t'($urandom_range(0, 255));
      logic snap_valid = events && ($urandom_range(0, 5) == 0);
      offset_t snap_offset = ($urandom_range(
          0, 1
      ) == 0) ? epoch_offset : offset_t'($urandom_range(
          0, 255
      ));
      foreach (chans[k]) begin
        send_visit(chans[k], b, epoch_valid, epoch_offset, snap_valid, snap_offset);
      end
      if (epoch_valid) send_marker(b);
    end
  endtask

  // start state that puts the next code epoch at offset t of block start (t up to 256)
  task automatic install_epoch_at(int chan, int t, longint start, int int_len);
    ctl_ctx_t c = make_ctl(chan, 1 + chan % 37, int_len, 32'sd0, 32'h1000_0000);
    int chips_left = (t + 15) / 16;
    int first_step = t - 16 * (chips_left - 1);
    logic [31:0] frac = 32'((16 - first_step) * 32'h1000_0000);
    if (t == 0) begin
      install(chan, c, start, 64'h1234_5678_9abc_def0, 32'h0000_0000, 0, 0);
    end else begin
      install(chan, c, start, 64'h1234_5678_9abc_def0, frac, 1023 - chips_left, 19);
    end
  endtask

  initial begin
    int chans[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "ca";
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    dump_offsets = '0;
    cm_reset_state = 27'o0742417664;
    cl_reset_state = 27'o0624145772;
    build_ca();
    build_l2(cm_reset_state, cl_reset_state);
    visit_valid = 1'b0;
    visit = '0;
    be_hold = 1'b0;
    be_ready = 1'b1;
    wb_ready = 1'b1;
    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "offsets": begin
        int targets[$] = '{0, 1, 2, 15, 16, 17, 127, 128, 254, 255, 256};
        foreach (targets[k]) begin
          automatic longint start = 1000 + 10 * k;
          install_epoch_at(k, targets[k], start, 1);
          chans = '{k};
          run_rounds(chans, start, 2, 1'b1);
          // rounds with no channel still send their markers
          send_marker(start + 2);
          send_marker(start + 3);
        end
      end
      "const", "ca": begin
        for (int c = 0; c < 3; c++) begin
          automatic
          ctl_ctx_t
          ctl = make_ctl(
              c,
              $urandom_range(
                  1, 37
              ),
              (c == 0) ? 1 : 2,
              $signed(
                  $urandom_range(0, 200000)
              ) - 100000,
              32'h1000_0000 + $urandom_range(
                  0, 4000) - 2000
          );
          install(c, ctl, 500, {$urandom, $urandom}, $urandom, $urandom_range(0, 1022),
                  $urandom_range(0, 19));
          chans.push_back(c);
        end
        run_rounds(chans, 500, 40, !$test$plusargs("noevents"));
      end
      "rates": begin
        automatic ctl_ctx_t ctl = make_ctl(5, 7, 4, 32'sd123456, 32'h1000_1234);
        ctl.pend_valid = 1'b1;
        ctl.pend_block = 16'(210);
        ctl.pend = ctl.cur;
        ctl.pend.carr_rate = -32'sd654321;
        ctl.pend.code_rate = 32'h0fff_e000;
        ctl.pend.int_len = 5'd5;
        ctl.step = '{valid: 1'b1, block: 16'(207), carr_step: 32'h8000_0000, period_adj: 7'd3};
        install(5, ctl, 200, 64'hffff_fff0_0000_0000, 32'h8000_0000, 1000, 18);
        chans = '{5};
        run_rounds(chans, 200, 80, 1'b1);
      end
      "l2": begin
        automatic ctl_ctx_t ctl = make_ctl(20, 3, 1, 32'sd654321, 32'h1000_0010);
        ctl.cur.aid_en = 1'b1;
        ctl.cur.aid_q  = -32'sd54321;
        ctl.cur.aid_r  = 7'd53;
        install(20, ctl, 300, 64'h0000_0001_0000_0000, 32'hfff0_0000, 20455, 74);
        ctl = make_ctl(21, 4, 1, -32'sd9999, 32'h0fff_fff0);
        install(21, ctl, 300, 64'h0, 32'h0, 7, 0);
        chans = '{20, 21};
        run_rounds(chans, 300, 30, 1'b1);
      end
      "search": begin
        automatic ctl_ctx_t ctl = make_ctl(20, 5, 1, 32'sd4321, 32'h2000_0000 - 32'd333);
        ctl.mode = ModeClSearch;
        install(20, ctl, 700, 64'h0, 32'h1234_5678, 20400, 73);
        ctl = make_ctl(22, 6, 1, -32'sd1234, 32'h2000_0000 - 32'd4321);
        ctl.mode = ModeClVerify;
        install(22, ctl, 700, 64'h0, 32'h8765_4321, 20300, 10);
        ctl = make_ctl(23, 7, 1, 32'sd0, 32'h2000_0000);
        ctl.mode = ModeClSearch;
        install(23, ctl, 700, 64'h0, 32'h0, 20000, 74);
        // epoch on the last sample of block 701, prompt arm edge in block 702
        ctl = make_ctl(24, 8, 1, 32'sd0, 32'h2000_0000);
        ctl.mode = ModeClSearch;
        install(24, ctl, 700, 64'h0, 32'h2000_0000, 20396, 5);
        chans = '{20, 22, 23, 24};
        run_rounds(chans, 700, 1300, 1'b1);
      end
      // A marker waits in the back end's output register while three visits each queue a
      // dump, so every dump sum is held in the merge until the back end takes the marker.
      "acc_full": begin
        be_hold = 1'b1;
        send_marker(399);
        for (int c = 0; c < 3; c++) begin
          install_epoch_at(c, 100 + 20 * c, 400, 1);
          chans.push_back(c);
        end
        run_rounds(chans, 400, 1, 1'b0);
        repeat (3000) @(posedge clk);
        be_hold = 1'b0;
        run_rounds(chans, 401, 2, 1'b0);
      end
      default: begin
        $display("TEST FAILED unknown test %s", test);
        $fatal(1);
      end
    endcase

    while (wb_seen < visits_sent || expected_entries.size() != 0 || expected_latches.size() != 0)
    begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (errors != 0) begin
      $display("TEST FAILED %0d mismatches", errors);
      $fatal(1);
    end
    if (test == "offsets" && !(dump_offsets[0] && dump_offsets[1] && dump_offsets[254]
                               && dump_offsets[255])) begin
      $display("TEST FAILED dumps at offsets 0, 1, 254 and 255 not all seen");
      $fatal(1);
    end
    if (test == "ca" && gap_pct == 0 && stall_pct == 0 && idle_max > 4) begin
      $display("TEST FAILED %0d idle cycles between back-to-back visits", idle_max);
      $fatal(1);
    end
    if (test == "search" && clean_dumps == 0) begin
      $display("TEST FAILED no search dump checked");
      $fatal(1);
    end
    $display("TEST PASSED %s: %0d visits, %0d entries, %0d latches, %0d checked search dumps",
             test, visits_sent, entries_seen, latches_seen, clean_dumps);
    $display("longest gap between streams %0d cycles", idle_max);
    $finish;
  end

endmodule
