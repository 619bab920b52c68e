module tb_loop_aid;
  import hwk_pkg::*;
  import hwk_loop_pkg::*;

  localparam int unsigned TagW = 16;
  localparam longint unsigned WatchdogCycles = 4_000_000;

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
  logic in_ready;
  logic signed [32:0] doppler;
  logic [TagW-1:0] tag_in;
  logic out_valid;
  logic signed [32:0] quot;
  aid_rem_t rem;
  logic [TagW-1:0] tag_out;
  logic fold_in_valid;
  aid_rem_t fold_rem;
  logic fold_valid;
  logic [15:0] fold_frac;

  // issue slots and the shared multipliers, as in the back end
  issue_slot_t slot;
  mul_req_t [1:0] req_a;
  mul_req_t [0:0] req_b;
  mul_p_t p_a;
  mul_p_t p_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= '0;
    else slot <= slot + 1'b1;
  end

  hwk_loop_mul_pair #(
      .NumA(2),
      .NumB(1)
  ) u_mul (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_a_i(req_a),
      .req_b_i(req_b),
      .p_a_o  (p_a),
      .p_b_o  (p_b)
  );

  hwk_loop_aid_split #(
      .TagW(TagW)
  ) u_split (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (in_valid),
      .ready_o  (in_ready),
      .doppler_i(doppler),
      .tag_i    (tag_in),
      .slot_i   (slot),
      .mul_a_o  (req_a[0]),
      .mul_b_o  (req_b[0]),
      .mul_a_i  (p_a),
      .mul_b_i  (p_b),
      .valid_o  (out_valid),
      .quot_o   (quot),
      .rem_o    (rem),
      .tag_o    (tag_out)
  );

  hwk_loop_aid_fold #(
      .Slots(SlotsCtlFold)
  ) u_fold (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(fold_in_valid),
      .rem_i  (fold_rem),
      .slot_i (slot),
      .mul_o  (req_a[1]),
      .mul_i  (p_a),
      .valid_o(fold_valid),
      .frac_o (fold_frac)
  );

  // the fold result stays valid until the next start, so it is checked on its first cycle
  logic fold_valid_q;

  always_ff @(posedge clk) fold_valid_q <= fold_valid;

  // floor division for either sign
  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  longint sent[$];
  longint fold_sent[$];
  int unsigned checked;
  int unsigned fold_checked;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
    if (rst_n && out_valid) begin
      longint d;
      longint q;
      longint r;
      if (sent.size() == 0) fail("output without input");
      d = sent.pop_front();
      if (tag_out != TagW'(checked)) fail("tag order");
      q = floor_div(60 * d, 77);
      r = 60 * d - 77 * q;
      if (longint'(quot) != q || longint'(rem) != r) begin
        fail($sformatf("D1 %0d: got q %0d r %0d, want %0d %0d", d, quot, rem, q, r));
      end
      checked++;
    end
    if (rst_n && fold_valid && !fold_valid_q) begin
      longint r;
      if (fold_sent.size() == 0) fail("fold output without input");
      r = fold_sent.pop_front();
      if (longint'(fold_frac) != (65536 * r) / 77)
        fail($sformatf("fold of %0d: %0d", r, fold_frac));
      fold_checked++;
    end
  end

  // one split at a time, each waiting for its slot
  task automatic send(longint d);
    @(negedge clk);
    while (!in_ready) @(negedge clk);
    in_valid = 1'b1;
    doppler  = 33'(d);
    tag_in   = TagW'(sent.size() + checked);
    sent.push_back(d);
    @(negedge clk);
    in_valid = 1'b0;
    doppler  = 33'($urandom());
    if ($urandom_range(0, 7) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
  endtask

  initial begin
    longint big;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%d", num_random)) num_random = 50000;
    void'($urandom(seed));
    cycle = 0;
    checked = 0;
    fold_checked = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    doppler = '0;
    tag_in = '0;
    fold_in_valid = 1'b0;
    fold_rem = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int r = 0; r < 77; r++) begin
      @(negedge clk);
      fold_in_valid = 1'b1;
      fold_rem = aid_rem_t'(r);
      fold_sent.push_back(r);
      @(negedge clk);
      fold_in_valid = 1'b0;
      while (fold_sent.size() != 0) @(negedge clk);
    end

    // every doppler near zero, the extremes, then random ones
    for (longint d = -20000; d <= 20000; d++) send(d);
    big = longint'(1) <<< 32;
    send(big - 1);
    send(-big);
    send(big - 2);
    send(-big + 1);
    for (int n = 0; n < int'(num_random); n++) begin
      longint d;
      d = {$urandom(), $urandom()};
      send(d >>> (31 + $urandom_range(0, 31)));
    end

    repeat (60) @(negedge clk);
    if (sent.size() != 0 || fold_sent.size() != 0) fail("outputs missing");
    $display("TEST PASSED %0d splits, %0d folds", checked, fold_checked);
    $finish;
  end

endmodule
