module tb_code;
  import hwk_pkg::*;
  import hwk_code_pkg::*;

  localparam int unsigned NumPrn = 37;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam lfsr_state_t GpsPoly = 27'o445112474;

  // first 10 chips in octal, IS-GPS-200 Table 3-Ia
  localparam int unsigned CaFirstChips[NumPrn] = '{
      'o1440,
      'o1620,
      'o1710,
      'o1744,
      'o1133,
      'o1455,
      'o1131,
      'o1454,
      'o1626,
      'o1504,
      'o1642,
      'o1750,
      'o1764,
      'o1772,
      'o1775,
      'o1776,
      'o1156,
      'o1467,
      'o1633,
      'o1715,
      'o1746,
      'o1763,
      'o1063,
      'o1706,
      'o1743,
      'o1761,
      'o1770,
      'o1774,
      'o1127,
      'o1453,
      'o1625,
      'o1712,
      'o1745,
      'o1713,
      'o1134,
      'o1456,
      'o1713
  };

  // cm and cl initial and end states in octal, IS-GPS-200 Tables 3-IIa and 3-IIb
  localparam lfsr_state_t CmInit[NumPrn] = '{
      27'o742417664,
      27'o756014035,
      27'o002747144,
      27'o066265724,
      27'o601403471,
      27'o703232733,
      27'o124510070,
      27'o617316361,
      27'o047541621,
      27'o733031046,
      27'o713512145,
      27'o024437606,
      27'o021264003,
      27'o230655351,
      27'o001314400,
      27'o222021506,
      27'o540264026,
      27'o205521705,
      27'o064022144,
      27'o120161274,
      27'o044023533,
      27'o724744327,
      27'o045743577,
      27'o741201660,
      27'o700274134,
      27'o010247261,
      27'o713433445,
      27'o737324162,
      27'o311627434,
      27'o710452007,
      27'o722462133,
      27'o050172213,
      27'o500653703,
      27'o755077436,
      27'o136717361,
      27'o756675453,
      27'o435506112
  };

  localparam lfsr_state_t CmEnd[NumPrn] = '{
      27'o552566002,
      27'o034445034,
      27'o723443711,
      27'o511222013,
      27'o463055213,
      27'o667044524,
      27'o652322653,
      27'o505703344,
      27'o520302775,
      27'o244205506,
      27'o236174002,
      27'o654305531,
      27'o435070571,
      27'o630431251,
      27'o234043417,
      27'o535540745,
      27'o043056734,
      27'o731304103,
      27'o412120105,
      27'o365636111,
      27'o143324657,
      27'o110766462,
      27'o602405203,
      27'o177735650,
      27'o630177560,
      27'o653467107,
      27'o406576630,
      27'o221777100,
      27'o773266673,
      27'o100010710,
      27'o431037132,
      27'o624127475,
      27'o154624012,
      27'o275636742,
      27'o644341556,
      27'o514260662,
      27'o133501670
  };

  localparam lfsr_state_t ClInit[NumPrn] = '{
      27'o624145772,
      27'o506610362,
      27'o220360016,
      27'o710406104,
      27'o001143345,
      27'o053023326,
      27'o652521276,
      27'o206124777,
      27'o015563374,
      27'o561522076,
      27'o023163525,
      27'o117776450,
      27'o606516355,
      27'o003037343,
      27'o046515565,
      27'o671511621,
      27'o605402220,
      27'o002576207,
      27'o525163451,
      27'o266527765,
      27'o006760703,
      27'o501474556,
      27'o743747443,
      27'o615534726,
      27'o763621420,
      27'o720727474,
      27'o700521043,
      27'o222567263,
      27'o132765304,
      27'o746332245,
      27'o102300466,
      27'o255231716,
      27'o437661701,
      27'o717047302,
      27'o222614207,
      27'o561123307,
      27'o240713073
  };

  localparam lfsr_state_t ClEnd[NumPrn] = '{
      27'o267724236,
      27'o167516066,
      27'o771756405,
      27'o047202624,
      27'o052770433,
      27'o761743665,
      27'o133015726,
      27'o610611511,
      27'o352150323,
      27'o051266046,
      27'o305611373,
      27'o504676773,
      27'o272572634,
      27'o731320771,
      27'o631326563,
      27'o231516360,
      27'o030367366,
      27'o713543613,
      27'o232674654,
      27'o641733155,
      27'o730125345,
      27'o000316074,
      27'o171313614,
      27'o001523662,
      27'o023457250,
      27'o330733254,
      27'o625055726,
      27'o476524061,
      27'o602066031,
      27'o012412526,
      27'o705144501,
      27'o615373171,
      27'o041637664,
      27'o100107264,
      27'o634251723,
      27'o257012032,
      27'o703702423
  };

  // independent reference for the generators
  class code_model;
    static function int unsigned g2_tap(int unsigned prn, bit second);
      int unsigned t1;
      int unsigned t2;
      hwk_model_code_pkg::ca_tap_pair(prn, t1, t2);
      return second ? t2 : t1;
    endfunction

    // chips of one full period, stage k of the registers at index k
    static function void ca_code(int unsigned prn, output bit code[CaLength]);
      bit g1 [1:10];
      bit g2 [1:10];
      bit f1;
      bit f2;
      for (int k = 1; k <= 10; k++) begin
        g1[k] = 1'b1;
        g2[k] = 1'b1;
      end
      for (int n = 0; n < CaLength; n++) begin
        code[n] = g1[10] ^ g2[g2_tap(prn, 1'b0)] ^ g2[g2_tap(prn, 1'b1)];
        f1 = g1[3] ^ g1[10];
        f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
        for (int k = 10; k > 1; k--) begin
          g1[k] = g1[k-1];
          g2[k] = g2[k-1];
        end
        g1[1] = f1;
        g2[1] = f2;
      end
    endfunction

    static function bit [26:0] lfsr_next(bit [26:0] s, bit [26:0] poly);
      bit [26:0] next;
      next = s >> 1;
      if (s[0]) begin
        next = next ^ poly;
      end
      return next;
    endfunction

    static function bit [26:0] lfsr_advance(bit [26:0] s, bit [26:0] poly, int unsigned steps);
      for (int unsigned n = 0; n < steps; n++) begin
        s = lfsr_next(s, poly);
      end
      return s;
    endfunction

    static function bit [26:0] mat_vec(bit [26:0] rows[27], bit [26:0] s);
      bit [26:0] result;
      for (int r = 0; r < 27; r++) begin
        result[r] = ^(rows[r] & s);
      end
      return result;
    endfunction
  endclass

  // bench state
  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned errors;
  longint unsigned cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("TEST FAILED watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED %s", msg);
    $fatal(1, "%s", msg);
  endfunction

  // c/a generator
  logic              ca_load;
  logic        [5:0] ca_prn;
  logic              ca_step_en;
  logic              ca_chip;
  gold_state_t       ca_g1;
  gold_state_t       ca_g2;

  hwk_code_ca_gen u_ca (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .load_i    (ca_load),
      .load_prn_i(ca_prn),
      .load_g1_i ('1),
      .load_g2_i ('1),
      .step_i    (ca_step_en),
      .chip_o    (ca_chip),
      .g1_o      (ca_g1),
      .g2_o      (ca_g2)
  );

  // one lfsr generator per prn
  logic        lfsr_load;
  lfsr_state_t lfsr_load_state[NumPrn];
  logic        lfsr_step_en;
  logic        lfsr_chip      [NumPrn];
  lfsr_state_t lfsr_state     [NumPrn];

  for (genvar p = 0; p < NumPrn; p++) begin : g_lfsr
    hwk_code_lfsr_gen u_lfsr (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .poly_i      (GpsPoly),
        .load_i      (lfsr_load),
        .load_state_i(lfsr_load_state[p]),
        .step_i      (lfsr_step_en),
        .chip_o      (lfsr_chip[p]),
        .state_o     (lfsr_state[p])
    );
  end

  // jump unit
  lfsr_state_t   [LfsrW-1:0] jump_rows;
  logic                      jump_req_valid;
  logic                      jump_req_ready;
  lfsr_state_t               jump_req_state;
  period_count_t             jump_req_count;
  logic                      jump_result_valid;
  lfsr_state_t               jump_result_state;

  hwk_code_jump u_jump (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .jump_row_i    (jump_rows),
      .req_valid_i   (jump_req_valid),
      .req_ready_o   (jump_req_ready),
      .req_state_i   (jump_req_state),
      .req_count_i   (jump_req_count),
      .result_valid_o(jump_result_valid),
      .result_state_o(jump_result_state)
  );

  lfsr_state_t cl_jump_rows[LfsrW];
  bit [26:0] model_rows[27];

  // case files are read relative to the repository root unless +cases=DIR is given
  initial begin
    string cases_dir;
    if (!$value$plusargs("cases=%s", cases_dir)) begin
      cases_dir = "dv/tests/cases";
    end
    $readmemh({cases_dir, "/code_cl_jump_rows.hex"}, cl_jump_rows);
  end

  task automatic set_rows_cl();
    for (int r = 0; r < LfsrW; r++) begin
      jump_rows[r]  = cl_jump_rows[r];
      model_rows[r] = cl_jump_rows[r];
    end
  endtask

  // issue one jump with random valid delay, return the result
  task automatic jump(input lfsr_state_t state, input int unsigned count,
                      output lfsr_state_t result);
    repeat ($urandom_range(0, 3)) @(posedge clk);
    jump_req_valid <= 1'b1;
    jump_req_state <= state;
    jump_req_count <= period_count_t'(count);
    @(posedge clk);
    while (!jump_req_ready) @(posedge clk);
    jump_req_valid <= 1'b0;
    jump_req_state <= lfsr_state_t'($urandom);
    while (!jump_result_valid) @(posedge clk);
    result = jump_result_state;
  endtask

  // c/a first chips against the table and full periods against the model
  task automatic check_ca();
    bit code[CaLength];
    for (int unsigned prn = 1; prn <= NumPrn; prn++) begin
      int unsigned first = 0;
      code_model::ca_code(prn, code);
      @(negedge clk);
      ca_load = 1'b1;
      ca_prn  = 6'(prn);
      @(negedge clk);
      ca_load = 1'b0;
      for (int n = 0; n < CaLength; n++) begin
        if (n < 10) begin
          first = (first << 1) | 32'(ca_chip);
        end
        if (ca_chip !== code[n]) begin
          fail($sformatf("prn %0d c/a chip %0d is %b, model %b", prn, n, ca_chip, code[n]));
        end
        ca_step_en = 1'b1;
        while ($urandom_range(
            0, 3
        ) == 0) begin
          ca_step_en = 1'b0;
          @(negedge clk);
          ca_step_en = 1'b1;
        end
        @(negedge clk);
        ca_step_en = 1'b0;
      end
      if (first != CaFirstChips[prn-1]) begin
        fail($sformatf("prn %0d first chips %o, table %o", prn, first, CaFirstChips[prn-1]));
      end
      if (ca_g1 !== '1 || ca_g2 !== '1) begin
        fail($sformatf("prn %0d registers not all ones after one period", prn));
      end
    end
    $display("c/a: %0d prns checked against Table 3-Ia and the model", NumPrn);
  endtask

  // every lfsr generator from its initial to its end state
  task automatic run_lfsr(input bit cl);
    int unsigned last;
    bit [26:0] model[NumPrn];
    last = cl ? ClLength - 1 : CmLength - 1;
    @(negedge clk);
    for (int p = 0; p < NumPrn; p++) begin
      lfsr_load_state[p] = cl ? ClInit[p] : CmInit[p];
      model[p] = lfsr_load_state[p];
    end
    lfsr_load = 1'b1;
    @(negedge clk);
    lfsr_load = 1'b0;
    for (int unsigned n = 0; n < last; n++) begin
      if (!cl) begin
        for (int p = 0; p < NumPrn; p++) begin
          if (lfsr_state[p] !== model[p] || lfsr_chip[p] !== model[p][0]) begin
            fail($sformatf(
                 "prn %0d cm state %o at chip %0d, model %o", p + 1, lfsr_state[p], n, model[p]));
          end
          model[p] = code_model::lfsr_next(model[p], GpsPoly);
        end
      end
      lfsr_step_en = 1'b1;
      if (!cl && $urandom_range(0, 7) == 0) begin
        lfsr_step_en = 1'b0;
        @(negedge clk);
        lfsr_step_en = 1'b1;
      end
      @(negedge clk);
      lfsr_step_en = 1'b0;
    end
    for (int p = 0; p < NumPrn; p++) begin
      lfsr_state_t expected;
      expected = cl ? ClEnd[p] : CmEnd[p];
      if (lfsr_state[p] !== expected) begin
        fail($sformatf(
             "prn %0d %s end state %o, table %o", p + 1, cl ? "cl" : "cm", lfsr_state[p], expected
             ));
      end
    end
    $display("%s: %0d prns reach the table end state", cl ? "cl" : "cm", NumPrn);
  endtask

  // jump matrix file against 10230 register steps
  task automatic check_rows();
    for (int c = 0; c < LfsrW; c++) begin
      bit [26:0] column;
      column = code_model::lfsr_advance(27'(1) << c, GpsPoly, CmLength);
      for (int r = 0; r < LfsrW; r++) begin
        if (model_rows[r][c] != column[r]) begin
          fail($sformatf("jump matrix entry %0d,%0d differs from 10230 steps", r, c));
        end
      end
    end
  endtask

  // cl rollover reached by 74 jumps and one cm period of steps
  task automatic check_cl_rollover();
    lfsr_state_t jumped[NumPrn];
    set_rows_cl();
    for (int p = 0; p < NumPrn; p++) begin
      jump(ClInit[p], CmPeriodsPerCl - 1, jumped[p]);
    end
    @(negedge clk);
    for (int p = 0; p < NumPrn; p++) begin
      lfsr_load_state[p] = jumped[p];
    end
    lfsr_load = 1'b1;
    @(negedge clk);
    lfsr_load = 1'b0;
    lfsr_step_en = 1'b1;
    repeat (CmLength - 1) @(negedge clk);
    lfsr_step_en = 1'b0;
    for (int p = 0; p < NumPrn; p++) begin
      if (lfsr_state[p] !== ClEnd[p]) begin
        fail($sformatf(
             "prn %0d cl rollover by jump gives %o, table %o", p + 1, lfsr_state[p], ClEnd[p]));
      end
    end
    $display("cl rollover by jump: %0d prns", NumPrn);
  endtask

  // random matrices, states and counts against the model
  task automatic check_jump_random(int unsigned trials);
    for (int t = 0; t < trials; t++) begin
      lfsr_state_t state;
      lfsr_state_t result;
      bit [26:0] expected;
      int unsigned count;
      if (t % 4 == 0) begin
        set_rows_cl();
        count = $urandom_range(0, 3);
        state = lfsr_state_t'($urandom);
        expected = code_model::lfsr_advance(state, GpsPoly, count * CmLength);
      end else begin
        for (int r = 0; r < LfsrW; r++) begin
          model_rows[r] = 27'($urandom);
          jump_rows[r]  = model_rows[r];
        end
        count = (t % 4 == 1) ? 127 : $urandom_range(0, 127);
        state = lfsr_state_t'($urandom);
        expected = state;
        for (int unsigned n = 0; n < count; n++) begin
          expected = code_model::mat_vec(model_rows, expected);
        end
      end
      jump(state, count, result);
      if (result !== expected) begin
        fail($sformatf("jump trial %0d n=%0d gives %o, model %o", t, count, result, expected));
      end
    end
    $display("jump: %0d random trials", trials);
  endtask

  // inverse steps undo the forward steps
  task automatic check_pkg(int unsigned trials);
    for (int t = 0; t < trials; t++) begin
      gold_state_t g;
      lfsr_state_t s;
      g = gold_state_t'($urandom);
      s = lfsr_state_t'($urandom);
      if (g1_step_back(g1_step(g)) !== g || g2_step_back(g2_step(g)) !== g) begin
        fail($sformatf("gold inverse step fails for %b", g));
      end
      if (lfsr_step_back(lfsr_step(s, GpsPoly), GpsPoly) !== s) begin
        fail($sformatf("lfsr inverse step fails for %o", s));
      end
      if (lfsr_step(s, GpsPoly) !== code_model::lfsr_next(s, GpsPoly)) begin
        fail($sformatf("lfsr_step differs from the model for %o", s));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycles = 0;
    rst_n = 1'b0;
    ca_load = 1'b0;
    ca_prn = 6'd1;
    ca_step_en = 1'b0;
    lfsr_load = 1'b0;
    lfsr_step_en = 1'b0;
    jump_req_valid = 1'b0;
    jump_req_state = '0;
    jump_req_count = '0;
    for (int p = 0; p < NumPrn; p++) begin
      lfsr_load_state[p] = '0;
    end
    for (int r = 0; r < LfsrW; r++) begin
      jump_rows[r] = '0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    check_pkg(1000);
    set_rows_cl();
    check_rows();
    check_ca();
    run_lfsr(1'b0);
    run_lfsr(1'b1);
    check_cl_rollover();
    check_jump_random(60);

    if (errors == 0) begin
      $display("TEST PASSED tb_code seed %0d", seed);
    end
    $finish;
  end

endmodule
