module tb_disc_quot;
  import hwk_pkg::*;
  import hwk_disc_pkg::*;

  localparam int unsigned TagW = 16;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned num_random;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(string reason);
    $display("TEST FAILED %s", reason);
    $fatal(1, reason);
  endtask

  logic in_valid;
  mag_t early;
  mag_t late;
  logic [TagW-1:0] tag_in;
  logic out_valid;
  disc_t ratio;
  logic [TagW-1:0] tag_out;

  hwk_disc_quot #(
      .TagW(TagW)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .early_i(early),
      .late_i (late),
      .tag_i  (tag_in),
      .valid_o(out_valid),
      .ratio_o(ratio),
      .tag_o  (tag_out)
  );

  // exact ratio in 2^-15 from 64-bit integer division
  function automatic longint expected(longint e, longint l);
    longint n;
    longint d;
    longint q;
    d = e + l;
    if (d == 0) return 0;
    n = (e >= l) ? e - l : l - e;
    q = (n <<< 15) / d;
    if (q > 32767) q = 32767;
    return (e >= l) ? q : -q;
  endfunction

  typedef struct {
    longint e;
    longint l;
  } pair_t;

  pair_t sent[$];
  int unsigned checked;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
    if (rst_n && out_valid) begin
      pair_t p;
      if (sent.size() == 0) fail("output without input");
      p = sent.pop_front();
      if (tag_out != TagW'(checked)) fail("tag order");
      if (longint'(ratio) != expected(p.e, p.l)) begin
        fail($sformatf("|E| %0d |L| %0d: got %0d want %0d", p.e, p.l, ratio, expected(p.e, p.l)));
      end
      checked++;
    end
  end

  task automatic send(longint e, longint l);
    @(negedge clk);
    in_valid = 1'b1;
    early = mag_t'(e);
    late = mag_t'(l);
    tag_in = TagW'(sent.size() + checked);
    sent.push_back('{e: e, l: l});
    @(negedge clk);
    in_valid = 1'b0;
    // one division every 16 cycles at most
    repeat (14) @(negedge clk);
    if ($urandom_range(0, 7) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
  endtask

  function automatic longint rand_mag();
    longint v;
    v = {$urandom(), $urandom()};
    return (v & ((longint'(1) <<< 37) - 1)) >> $urandom_range(0, 36);
  endfunction

  initial begin
    longint top;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%d", num_random)) num_random = 20000;
    void'($urandom(seed));
    cycle = 0;
    checked = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    early = '0;
    late = '0;
    tag_in = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // every pair up to 63, then the largest envelopes and random ones
    for (int e = 0; e < 64; e++) begin
      for (int l = 0; l < 64; l++) send(e, l);
    end
    top = (longint'(1) <<< 37) - 1;
    send(top, top);
    send(top, 0);
    send(0, top);
    send(top, top - 1);
    send(top - 1, top);
    for (int n = 0; n < int'(num_random); n++) begin
      longint e;
      longint l;
      e = rand_mag();
      if ($urandom_range(0, 3) == 0) begin
        l = e + longint'($urandom_range(0, 8)) - 4;
        send(e, (l < 0) ? 0 : l);
      end else begin
        send(e, rand_mag());
      end
    end

    repeat (40) @(negedge clk);
    if (sent.size() != 0) fail("outputs missing");
    $display("TEST PASSED %0d pairs", checked);
    $finish;
  end

endmodule
