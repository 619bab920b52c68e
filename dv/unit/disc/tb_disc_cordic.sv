module tb_disc_cordic;
  import hwk_pkg::*;
  import hwk_disc_pkg::*;

  localparam int unsigned TagW = 16;
  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam real Gain = 1.6467602578654548;
  localparam real TwoPi = 6.283185307179586;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned num_vectors;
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
  vec_t x_in;
  vec_t y_in;
  logic [TagW-1:0] tag_in;
  logic out_valid;
  disc_t angle;
  mag_t mag;
  logic [TagW-1:0] tag_out;

  hwk_disc_cordic #(
      .TagW(TagW)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .x_i    (x_in),
      .y_i    (y_in),
      .tag_i  (tag_in),
      .valid_o(out_valid),
      .angle_o(angle),
      .mag_o  (mag),
      .tag_o  (tag_out)
  );

  // the documented iteration, in 64-bit integers
  class cordic_ref;
    static function void run(longint x, longint y, output longint angle, output longint mag);
      longint table_value[16] = '{
          2097152,
          1238021,
          654136,
          332050,
          166669,
          83416,
          41718,
          20860,
          10430,
          5215,
          2608,
          1304,
          652,
          326,
          163,
          81
      };
      longint z;
      longint xn;
      if (x < 0) begin
        x = -4 * x;
        y = -4 * y;
        z = 1 << 23;
      end else begin
        x = 4 * x;
        y = 4 * y;
        z = 0;
      end
      for (int i = 0; i < 16; i++) begin
        if (y >= 0) begin
          xn = x + (y >>> i);
          y  = y - (x >>> i);
          z  = z + table_value[i];
        end else begin
          xn = x - (y >>> i);
          y  = y + (x >>> i);
          z  = z - table_value[i];
        end
        x = xn;
      end
      z = ((z % (1 << 24)) + (1 << 24)) % (1 << 24);
      angle = longint'(16'(((z + 128) % (1 << 24)) >> 8));
      if (angle >= 32768) angle = angle - 65536;
      mag = x;
    endfunction
  endclass

  typedef struct {
    longint x;
    longint y;
  } vector_t;

  vector_t sent[$];
  int unsigned checked;
  real worst_angle;
  real worst_mag;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
    if (rst_n && out_valid) begin
      vector_t v;
      longint want_angle;
      longint want_mag;
      real true_angle;
      real true_mag;
      real err;
      if (sent.size() == 0) fail("output without input");
      v = sent.pop_front();
      if (tag_out != TagW'(checked)) fail("tag order");
      cordic_ref::run(v.x, v.y, want_angle, want_mag);
      if (longint'(angle) != want_angle || longint'(mag) != want_mag) begin
        fail($sformatf(
             "(%0d, %0d): got angle %0d mag %0d, want %0d %0d",
             v.x,
             v.y,
             angle,
             mag,
             want_angle,
             want_mag
             ));
      end
      true_mag = $sqrt(real'(v.x) * real'(v.x) + real'(v.y) * real'(v.y));
      if (true_mag >= 16384.0) begin
        true_angle = $atan2(real'(v.y), real'(v.x)) / TwoPi * 65536.0;
        err = real'(angle) - true_angle;
        if (err > 32768.0) err = err - 65536.0;
        if (err < -32768.0) err = err + 65536.0;
        if (err < 0) err = -err;
        if (err > worst_angle) worst_angle = err;
        if (err > 2.0) fail($sformatf("(%0d, %0d): angle error %f lsb", v.x, v.y, err));
        err = real'(mag) - 4.0 * Gain * true_mag;
        if (err < 0) err = -err;
        if (err / (4.0 * Gain * true_mag) > worst_mag) worst_mag = err / (4.0 * Gain * true_mag);
        if (err > 0.001 * 4.0 * Gain * true_mag + 4.0)
          fail($sformatf("(%0d, %0d): magnitude", v.x, v.y));
      end
      checked++;
    end
  end

  // a pass may not enter 4, 8 or 12 cycles after another, while it holds the ring's first stage
  longint unsigned issued[$];

  function automatic bit ring_busy(longint unsigned now);
    foreach (issued[k]) begin
      if ((now - issued[k]) inside {4, 8, 12}) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic send(longint x, longint y);
    @(negedge clk);
    while (ring_busy(cycle)) @(negedge clk);
    issued.push_back(cycle);
    if (issued.size() > 12) void'(issued.pop_front());
    in_valid = 1'b1;
    x_in = vec_t'(x);
    y_in = vec_t'(y);
    tag_in = TagW'(sent.size() + checked);
    sent.push_back('{x: x, y: y});
    @(negedge clk);
    in_valid = 1'b0;
    x_in = vec_t'($urandom());
    if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
  endtask

  function automatic longint rand_value(int unsigned bits);
    longint v;
    v = {$urandom(), $urandom()};
    v = v >>> (64 - bits);
    return v;
  endfunction

  initial begin
    longint big;
    longint edge_values[9];
    big = longint'(1) <<< 32;
    edge_values = '{0, 1, -1, big - 1, -big, big - 2, -big + 1, 256, -256};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%d", num_vectors)) num_vectors = 20000;
    void'($urandom(seed));
    cycle = 0;
    checked = 0;
    worst_angle = 0.0;
    worst_mag = 0.0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    x_in = '0;
    y_in = '0;
    tag_in = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (edge_values[i]) begin
      foreach (edge_values[j]) send(edge_values[i], edge_values[j]);
    end
    for (int n = 0; n < int'(num_vectors); n++) begin
      int unsigned bits;
      bits = $urandom_range(9, 33);
      send(rand_value(bits), rand_value(bits));
    end

    repeat (40) @(negedge clk);
    if (sent.size() != 0) fail("outputs missing");
    $display("worst angle error %f lsb of 2^-16 cycle, worst magnitude error %f", worst_angle,
             worst_mag);
    $display("TEST PASSED %0d vectors", checked);
    $finish;
  end

endmodule
