module tb_snap;
  import hwk_pkg::*;

  localparam longint unsigned WatchdogCycles = 6_000_000;
  localparam int unsigned Inputs = 327_360;
  localparam int unsigned Words = 10_240;
  localparam logic [15:0] AddrStartLo = 16'h1000;
  localparam logic [15:0] AddrStartHi = 16'h1004;
  localparam logic [15:0] AddrShift = 16'h1008;
  localparam logic [15:0] AddrRelease = 16'h100C;
  localparam logic [15:0] AddrL1IfRate = 16'h1010;
  localparam logic [15:0] AddrL2IfRate = 16'h1014;
  localparam logic [15:0] AddrStatus = 16'h1018;
  localparam logic [15:0] AddrL1StartLo = 16'h1020;
  localparam logic [15:0] AddrL1StartHi = 16'h1024;
  localparam logic [15:0] AddrL2StartLo = 16'h1028;
  localparam logic [15:0] AddrL2StartHi = 16'h102C;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned seed;
  longint unsigned cycle;
  int unsigned checks;

  always #5 clk = ~clk;

  function automatic void fail(string msg);
    $display("TEST FAILED %s (cycle %0d)", msg, cycle);
    $fatal(1, "%s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
  end

  // dut
  logic                stream_valid;
  band_pair_t          stream;
  sample_index_t       sample_index;
  logic                sample_loss;
  logic                snap_next_valid;
  sample_index_t       snap_next;
  logic                snap_take;
  logic          [1:0] search_busy;
  logic                rd_valid;
  snap_rd_req_t        rd_req;
  snap_word_t          rd_data;
  snap_status_t  [1:0] status;
  logic                release_pulse;
  reg_req_t            reg_req;
  reg_rsp_t            reg_rsp;

  hwk_snap_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .stream_valid_i   (stream_valid),
      .stream_i         (stream),
      .sample_index_i   (sample_index),
      .sample_loss_i    (sample_loss),
      .snap_next_valid_o(snap_next_valid),
      .snap_next_o      (snap_next),
      .snap_take_i      (snap_take),
      .search_busy_i    (search_busy),
      .rd_valid_i       (rd_valid),
      .rd_req_i         (rd_req),
      .rd_data_o        (rd_data),
      .status_o         (status),
      .release_o        (release_pulse),
      .reg_req_i        (reg_req),
      .reg_rsp_o        (reg_rsp)
  );

  // input signal: a tone near each band's if with uniform noise
  int unsigned tone_rate[2];
  int          tone_amp [2];
  int          noise_amp[2];

  function automatic int unsigned mix32(longint unsigned value);
    longint unsigned x;
    x = value ^ (value >> 29);
    x = x * 64'hBF58476D1CE4E5B9;
    x = x ^ (x >> 32);
    x = x * 64'h94D049BB133111EB;
    x = x ^ (x >> 29);
    return x[31:0];
  endfunction

  function automatic int code_of(real level);
    int c;
    c = $rtoi($floor(level / 2.0));
    if (c > 7) c = 7;
    if (c < -8) c = -8;
    return c;
  endfunction

  function automatic sample_t gen_sample(int band, longint unsigned s);
    real phase;
    real ni;
    real nq;
    int unsigned h;
    sample_t result;
    phase = 2.0 * 3.14159265358979 * real'(32'(s * tone_rate[band])) / 4294967296.0;
    h = mix32(s * 4 + longint'(band) + (longint'(seed) << 40));
    ni = real'(int'(h[15:0]) - 32768) / 32768.0;
    nq = real'(int'(h[31:16]) - 32768) / 32768.0;
    result.i = 4'(code_of(real'(tone_amp[band]) * $cos(phase) + real'(noise_amp[band]) * ni));
    result.q = 4'(code_of(real'(tone_amp[band]) * $sin(phase) + real'(noise_amp[band]) * nq));
    return result;
  endfunction

  // stream: pairs at least four cycles apart, index as the sample port gives it
  longint unsigned pairs;
  longint unsigned origin;
  longint unsigned pause_at;
  logic            stream_on;
  logic            loss_request;
  int unsigned     gap;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pairs <= origin;
      stream_valid <= 1'b0;
      stream <= '0;
      sample_index <= '0;
      sample_loss <= 1'b0;
      gap <= 3;
    end else begin
      stream_valid <= 1'b0;
      sample_loss  <= 1'b0;
      sample_index <= pairs;
      if (gap != 0) begin
        gap <= gap - 1;
      end else if (stream_on && pairs != pause_at) begin
        stream_valid <= 1'b1;
        stream.l1 <= gen_sample(0, pairs);
        stream.l2 <= gen_sample(1, pairs);
        sample_index <= pairs;
        pairs <= pairs + 1;
        gap <= 3 + ($urandom % 4);
        if (loss_request) begin
          sample_loss  <= 1'b1;
          loss_request <= 1'b0;
        end
      end
    end
  end

  // scheduler: takes the offered start some samples after it passed
  int unsigned   takes;
  sample_index_t expect_next;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_take <= 1'b0;
    end else begin
      snap_take <= 1'b0;
      if (snap_next_valid && !snap_take && (pairs > snap_next + 300)) begin
        if (snap_next != expect_next)
          fail($sformatf("snap_next %0d, expected %0d", snap_next, expect_next));
        snap_take <= 1'b1;
        takes <= takes + 1;
      end
    end
  end

  int unsigned releases;

  always @(posedge clk) begin
    if (rst_n && release_pulse) releases <= releases + 1;
  end

  // register access
  task automatic reg_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    int unsigned wait_cycles;
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    reg_req.wstrb = 4'hF;
    @(negedge clk);
    reg_req.valid = 1'b0;
    wait_cycles   = 0;
    while (!reg_rsp.ready) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 8) fail($sformatf("no response at 0x%04h", addr));
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    @(negedge clk);
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] wdata, logic expect_error);
    logic [31:0] rdata;
    logic error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error != expect_error)
      fail($sformatf("write 0x%04h: error %0b, expected %0b", addr, error, expect_error));
    if (rdata != 0) fail($sformatf("write 0x%04h answered with data 0x%08h", addr, rdata));
    checks++;
  endtask

  task automatic reg_check(logic [15:0] addr, logic [31:0] expected);
    logic [31:0] rdata;
    logic error;
    reg_access(1'b0, addr, '0, rdata, error);
    if (error || rdata != expected) begin
      fail($sformatf("read 0x%04h: 0x%08h error %0b, expected 0x%08h", addr, rdata, error, expected
           ));
    end
    checks++;
  endtask

  task automatic capture(longint unsigned block, logic [1:0] mask, logic expect_error);
    reg_write(AddrStartLo, block[31:0], 1'b0);
    reg_write(AddrStartHi, {6'd0, mask, block[55:32]}, expect_error);
  endtask

  function automatic logic [31:0] status_word(logic [2:0] l1, logic [2:0] l2, logic [1:0] refused);
    return {22'd0, refused, 1'b0, l2, 1'b0, l1};
  endfunction

  // reference model, written from the snapshot arithmetic
  int          table_cos   [            256];
  int          table_sin   [            256];
  int          sum_i       [Inputs/1023*128];
  int          sum_q       [Inputs/1023*128];
  logic [31:0] expect_words[              2] [Words];

  function automatic int round_entry(real value);
    return $rtoi($floor(value + 0.5));
  endfunction

  function automatic int floor_div(int value, int divisor);
    int r;
    r = value % divisor;
    if (r < 0) r += divisor;
    return (value - r) / divisor;
  endfunction

  function automatic int unsigned reverse8(int unsigned value);
    int unsigned result = 0;
    for (int k = 0; k < 8; k++) if (value[k]) result |= 1 << (7 - k);
    return result;
  endfunction

  task automatic model_band(int band, longint unsigned start, int unsigned rate, int shift);
    for (int m = 0; m < Inputs / 1023 * 128; m++) begin
      sum_i[m] = 0;
      sum_q[m] = 0;
    end
    for (int n = 0; n < Inputs; n++) begin
      sample_t x;
      longint unsigned theta;
      int unsigned k;
      int xi, xq, m;
      x = gen_sample(band, start + longint'(n));
      xi = 2 * int'(x.i) + 1;
      xq = 2 * int'(x.q) + 1;
      theta = (longint'(n) * longint'(rate)) % 64'h1_0000_0000;
      k = 32'((theta + longint'(reverse8(n % 256)) * 65536) % 64'h1_0000_0000) / 32'h0100_0000;
      m = int'((longint'(n) * 128) / 1023);
      sum_i[m] += xi * table_cos[k] + xq * table_sin[k];
      sum_q[m] += xq * table_cos[k] - xi * table_sin[k];
    end
    for (int w = 0; w < Words; w++) begin
      for (int j = 0; j < 4; j++) begin
        int ci, cq;
        ci = floor_div(sum_i[4*w+j], 2 ** (shift + 1));
        cq = floor_div(sum_q[4*w+j], 2 ** (shift + 1));
        ci = (ci > 7) ? 7 : (ci < -8) ? -8 : ci;
        cq = (cq > 7) ? 7 : (cq < -8) ? -8 : cq;
        expect_words[band][w][8*j+:8] = {4'(ci), 4'(cq)};
      end
    end
  endtask

  // read a band and compare every word
  int unsigned words_checked;
  int unsigned saturated;
  int unsigned codes_seen[2][16];

  // the tone sits within 0.01 Hz of the if, so after mixing it must be a steady phasor
  task automatic read_band(int band);
    logic [31:0] word;
    real sum_re;
    real sum_im;
    real sum_abs;
    sum_re = 0.0;
    sum_im = 0.0;
    sum_abs = 0.0;
    rd_req.band = band_e'(band);
    for (int w = 0; w < Words + SnapReadLatency; w++) begin
      if (w >= SnapReadLatency) begin
        if (rd_data != expect_words[band][w-SnapReadLatency]) begin
          fail($sformatf(
               "band %0d word %0d: 0x%08h, expected 0x%08h",
               band,
               w - SnapReadLatency,
               rd_data,
               expect_words[band][w-SnapReadLatency]
               ));
        end
        word = rd_data;
        for (int j = 0; j < 4; j++) begin
          codes_seen[band][word[8*j+4+:4]]++;
          if (word[8*j+4+:4] == 4'h7 || word[8*j+4+:4] == 4'h8) saturated++;
          sum_re += real'(2 * int'($signed(word[8*j+4+:4])) + 1);
          sum_im += real'(2 * int'($signed(word[8*j+:4])) + 1);
          sum_abs += $sqrt(
              real'((2 * int'($signed(
                  word[8*j+4+:4]
              )) + 1) ** 2 + (2 * int'($signed(
                  word[8*j+:4]
              )) + 1) ** 2)
          );
        end
        words_checked++;
      end
      rd_valid = (w < Words);
      rd_req.addr = snap_addr_t'(w);
      @(negedge clk);
    end
    rd_valid = 1'b0;
    if ($sqrt(sum_re * sum_re + sum_im * sum_im) < 0.2 * sum_abs) begin
      fail($sformatf("band %0d: tone not at zero frequency after mixing", band));
    end
  endtask

  task automatic wait_pairs(longint unsigned count);
    longint unsigned target;
    target = pairs + count;
    while (pairs < target) @(negedge clk);
  endtask

  task automatic wait_held(logic [1:0] mask);
    while (!((!mask[0] || status[0].valid) && (!mask[1] || status[1].valid))) @(negedge clk);
  endtask

  task automatic check_status(logic [2:0] l1, logic [2:0] l2, logic [1:0] refused);
    reg_check(AddrStatus, status_word(l1, l2, refused));
    if ({status[0].invalid, status[0].capturing, status[0].valid} != l1 ||
        {status[1].invalid, status[1].capturing, status[1].valid} != l2) begin
      fail("status port");
    end
  endtask

  function automatic longint unsigned next_block(int ahead);
    return (pairs >> 8) + longint'(ahead);
  endfunction

  initial begin
    int unsigned rate[2];
    int shift[2];
    longint unsigned block;
    longint unsigned start;
    logic [31:0] rdata;
    logic error;
    int unsigned releases_before;

    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int k = 0; k < 256; k++) begin
      table_cos[k] = round_entry(127.0 * $cos(2.0 * 3.14159265358979 * k / 256.0));
      table_sin[k] = round_entry(127.0 * $sin(2.0 * 3.14159265358979 * k / 256.0));
    end

    rate[0]  = $urandom;
    rate[1]  = $urandom;
    shift[0] = 6 + ($urandom % 2);
    shift[1] = 7 + ($urandom % 2);
    for (int b = 0; b < 2; b++) begin
      tone_rate[b] = rate[b] + ($urandom % 4096) - 2048;
      tone_amp[b]  = 1 + ($urandom % 3);
      noise_amp[b] = 5 + ($urandom % 6);
    end

    stream_on = 1'b0;
    origin = 0;
    pause_at = '1;
    loss_request = 1'b0;
    search_busy = '0;
    rd_valid = 1'b0;
    rd_req = '0;
    reg_req = '0;
    takes = 0;
    releases = 0;
    checks = 0;
    words_checked = 0;
    saturated = 0;
    codes_seen = '{default: '0};
    expect_next = '0;

    // access in the first cycle out of reset, which is the second cycle after the port rises
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    reg_access(1'b1, AddrShift, 32'h0000_0305, rdata, error);
    if (error) fail("write in the first cycle after reset");
    reg_check(AddrShift, 32'h0000_0305);
    check_status(3'b000, 3'b000, 2'b00);

    // core reset in the middle of a capture
    stream_on = 1'b1;
    reg_write(AddrL1IfRate, rate[0], 1'b0);
    reg_write(AddrL2IfRate, rate[1], 1'b0);
    block = next_block(2);
    expect_next = block << 8;
    capture(block, 2'b11, 1'b0);
    check_status(3'b010, 3'b010, 2'b00);
    if (!snap_next_valid || snap_next != expect_next) fail("start not offered");
    start = expect_next + 400 + longint'($urandom % 400);
    while (pairs < start) @(negedge clk);
    if (takes != 1) fail("start not taken before the reset");
    origin = 64'h1_0000_0000 - 100_000 - longint'($urandom % 50_000);
    rst_n  = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (snap_next_valid || status != '0 || reg_rsp.ready) fail("state during core reset");
    rst_n = 1'b1;
    @(negedge clk);
    reg_access(1'b0, AddrStatus, '0, rdata, error);
    if (error || rdata != 0) fail("status in the first cycle after the core reset");
    reg_check(AddrShift, 32'h0);
    reg_check(AddrL1StartLo, 32'h0);
    reg_check(AddrL1IfRate, 32'h0);
    if (snap_next_valid) fail("start offered after the core reset");
    $display("core reset mid-capture: cleared");

    // full capture of both bands
    reg_write(AddrL1IfRate, rate[0], 1'b0);
    reg_write(AddrL2IfRate, rate[1], 1'b0);
    reg_write(AddrShift, {20'd0, 4'(shift[1]), 4'd0, 4'(shift[0])}, 1'b0);
    reg_check(AddrL2IfRate, rate[1]);
    block = next_block(2 + ($urandom % 3));
    start = block << 8;
    expect_next = start;
    capture(block, 2'b11, 1'b0);
    reg_check(AddrStartHi, 32'h0300_0000);
    reg_check(AddrL1StartLo, start[31:0]);
    reg_check(AddrL2StartHi, start[63:32]);
    check_status(3'b010, 3'b010, 2'b00);
    reg_write(AddrShift, 32'h0000_0F0F, 1'b0);
    reg_write(AddrL1IfRate, ~rate[0], 1'b0);
    fork
      model_band(0, start, rate[0], shift[0]);
      model_band(1, start, rate[1], shift[1]);
    join

    wait_pairs(2000);
    capture(next_block(4), 2'b01, 1'b1);
    check_status(3'b010, 3'b010, 2'b01);
    reg_write(AddrStatus, 32'h0000_0100, 1'b0);
    check_status(3'b010, 3'b010, 2'b00);
    search_busy = 2'b10;
    reg_write(AddrRelease, 32'h1, 1'b1);
    check_status(3'b010, 3'b010, 2'b10);
    search_busy = 2'b00;
    reg_write(AddrStatus, 32'h0000_0200, 1'b0);
    if (releases != 0) fail("refused release pulsed release_o");
    wait_held(2'b11);
    check_status(3'b001, 3'b001, 2'b00);
    if (takes != 2 || snap_next_valid) fail("start of the full capture not taken once");
    reg_check(AddrL2StartLo, start[31:0]);
    read_band(0);
    read_band(1);
    $display("full capture at sample %0d: %0d words checked", start, words_checked);

    // refusals while held
    capture(next_block(4), 2'b10, 1'b1);
    search_busy = 2'b01;
    reg_write(AddrRelease, 32'h0, 1'b1);
    capture(next_block(4), 2'b01, 1'b1);
    check_status(3'b001, 3'b001, 2'b11);
    search_busy = 2'b00;
    reg_write(AddrStatus, 32'h0000_0300, 1'b0);
    reg_check(AddrStartHi, 32'h0300_0000 | 32'(block >> 32));

    // release
    releases_before = releases;
    reg_write(AddrRelease, 32'h0, 1'b0);
    @(negedge clk);
    if (releases != releases_before + 1) fail("release_o not pulsed once");
    check_status(3'b000, 3'b000, 2'b00);
    reg_check(AddrL1StartLo, 32'h0);
    reg_write(AddrRelease, 32'h1, 1'b0);
    @(negedge clk);
    if (releases != releases_before + 2) fail("empty release not pulsed");
    check_status(3'b000, 3'b000, 2'b00);

    // capture while a search of that band is busy
    search_busy = 2'b01;
    capture(next_block(3), 2'b01, 1'b1);
    capture(next_block(3), 2'b11, 1'b1);
    check_status(3'b000, 3'b000, 2'b01);
    search_busy = 2'b00;
    reg_write(AddrStatus, 32'h0000_0100, 1'b0);

    // start blocks that have begun, and no band
    capture(next_block(0), 2'b11, 1'b1);
    capture(next_block(-3), 2'b01, 1'b1);
    capture(0, 2'b10, 1'b1);
    capture(next_block(3), 2'b00, 1'b1);
    if (snap_next_valid) fail("refused capture offered a start");
    check_status(3'b000, 3'b000, 2'b01);
    reg_write(AddrStatus, 32'h0000_0100, 1'b0);

    // a loss with no capture running changes nothing
    loss_request = 1'b1;
    wait_pairs(3);
    check_status(3'b000, 3'b000, 2'b00);

    // a start far ahead, with the high word of the index one above
    block = next_block(1) + (64'd1 << 24);
    capture(block, 2'b11, 1'b0);
    if (!snap_next_valid || snap_next != block << 8) fail("far start not offered");
    check_status(3'b010, 3'b010, 2'b00);
    reg_write(AddrRelease, 32'h1, 1'b0);
    if (snap_next_valid) fail("release left the start offered");
    check_status(3'b000, 3'b000, 2'b00);

    // the stream stopped on either side of a block edge
    reg_write(AddrL1IfRate, rate[0], 1'b0);
    reg_write(AddrShift, 32'(shift[0] - 1), 1'b0);
    block = next_block(2);
    pause_at = block << 8;
    while (pairs != pause_at) @(negedge clk);
    repeat (8) @(negedge clk);
    capture(block, 2'b01, 1'b1);
    reg_write(AddrStatus, 32'h0000_0100, 1'b0);
    block = block + 1;
    pause_at = (block << 8) - 1;
    while (pairs != pause_at) @(negedge clk);
    repeat (8) @(negedge clk);

    // sample loss during an l1 capture, which still runs to its end
    start = block << 8;
    expect_next = start;
    capture(block, 2'b01, 1'b0);
    check_status(3'b010, 3'b000, 2'b00);
    pause_at = '1;
    wait_pairs(3);
    check_status(3'b010, 3'b000, 2'b00);
    while (pairs < (block << 8) + 600) @(negedge clk);
    check_status(3'b010, 3'b000, 2'b00);
    loss_request = 1'b1;
    wait_pairs(3);
    check_status(3'b110, 3'b000, 2'b00);
    model_band(0, start, rate[0], shift[0] - 1);
    wait_held(2'b01);
    check_status(3'b101, 3'b000, 2'b00);
    if (takes != 3) fail("start of the l1 capture not taken");
    read_band(0);
    reg_write(AddrRelease, 32'h1, 1'b0);
    check_status(3'b000, 3'b000, 2'b00);

    // a band that is not captured keeps its data
    rd_req.band = BandL2;
    rd_req.addr = '0;
    rd_valid = 1'b1;
    @(negedge clk);
    rd_valid = 1'b0;
    repeat (SnapReadLatency - 1) @(negedge clk);
    if (rd_data != expect_words[1][0]) fail("l2 word 0 after the l1 capture");

    // an l2 capture alone also holds the snapshot
    block = next_block(2);
    expect_next = block << 8;
    capture(block, 2'b10, 1'b0);
    check_status(3'b000, 3'b010, 2'b00);
    reg_check(AddrL2StartLo, 32'(block << 8));
    reg_check(AddrL1StartLo, 32'h0);
    capture(next_block(4), 2'b01, 1'b1);
    check_status(3'b000, 3'b010, 2'b01);

    // a release stops a running capture
    while (pairs < (block << 8) + 600) @(negedge clk);
    reg_write(AddrRelease, 32'h1, 1'b0);
    check_status(3'b000, 3'b000, 2'b01);
    if (snap_next_valid) fail("start offered after the release");

    if (words_checked != 3 * Words) fail("word count");
    if (saturated == 0) fail("no saturated code seen");
    for (int c = 0; c < 16; c++) begin
      if (codes_seen[0][c] == 0 && codes_seen[1][c] == 0)
        fail($sformatf("code %0d never stored", c));
    end
    $display("TEST PASSED tb_snap seed %0d: %0d words, %0d register checks, %0d saturated codes",
             seed, words_checked, checks, saturated);
    $finish;
  end

endmodule
