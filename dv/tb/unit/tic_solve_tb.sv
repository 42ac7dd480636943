// Unit testbench of the acquisition solver on Experiment 1, tones and random MSDs, with tracker traffic.
module tic_solve_tb;
  import tic_pkg::*;
  import tic_cal_model_pkg::*;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam int unsigned RANDOM_CASES = 400;
  localparam int unsigned DEADLINE = CAL_EVENT - 8 - CAL_DECIDE;  // cycles from start to done
  localparam int unsigned TIMEOUT = 2000;
  localparam real PI = 3.14159265358979;
  localparam real TS = 1048576.0;  // 2^20 units per Ts

  logic clk;
  logic rst_ni;
  solve_req_t req;
  msd_state_t msd;
  solve_result_t result;
  div_req_t track_req;
  div_resp_t track_resp;

  int unsigned errors;
  int unsigned cases;
  int unsigned held_checked;
  int unsigned track_checked;
  int unsigned track_load;  // percent of cycles with a tracker request
  int unsigned worst_cycles[2][3];  // [dual][no, light or heavy tracker load]
  div_resp_t track_expected[$];

  function automatic void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  tic_solve u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .msd_i      (msd),
      .result_o   (result),
      .track_div_i(track_req),
      .track_div_o(track_resp)
  );

  // TRACKER TRAFFIC
  // Random requests on the tracker port, checked in order against integer division.
  initial
    forever begin
      @(posedge clk);
      #0.1ns;
      track_req = '0;
      if (rst_ni && $urandom_range(99) < track_load) begin
        track_req.valid = 1'b1;
        track_req.num   = DIV_NUM_W'({$urandom(), $urandom()} >> $urandom_range(63, 6));
        track_req.den   = DIV_DEN_W'($urandom() >> $urandom_range(31));
        track_req.tag   = DIV_TAG_W'($urandom());
        track_expected.push_back(divide(track_req));
      end
    end

  initial
    forever begin
      @(posedge clk);
      if (rst_ni && track_resp.valid) begin
        div_resp_t expected;
        if (track_expected.size() == 0) begin
          fail("tracker response without a request");
        end else begin
          expected = track_expected.pop_front();
          if (track_resp != expected) begin
            fail($sformatf("tracker response %p, expected %p", track_resp, expected));
          end
          track_checked++;
        end
      end
    end

  // CASES
  function automatic string ts(estimate_t value);
    return $sformatf("%8.4f", real'(value) / TS);
  endfunction

  // HELD PAIRS
  // t = d + s of one lane at full width, from the request alone
  function automatic wide_t full_total(int unsigned lane);
    int unsigned ways = ways_of(req.mode);
    int unsigned g = lane / ways;
    int unsigned m = lane % ways;
    int unsigned reference = int'(req.est_ref) % ways;
    int unsigned offset = (m + ways - reference) % ways;
    wide_t noise = wide_t'(req.sigma2) * 2 *
        (req.recursive ? (wide_t'(1) << 16) : (wide_t'(1) << req.block_log2));
    wide_t root[LANES];
    wide_t sum = 0;
    wide_t partial = 0;
    for (int unsigned c = 0; c < ways; c++) begin
      wide_t excess = wide_t'(msd.msd[g*ways+c][0]) - noise;
      root[c] = isqrt(excess < 0 ? wide_t'(0) : excess);
      sum += root[c];
    end
    for (int unsigned i = 1; i <= offset; i++) partial += root[(reference+i)%ways];
    return wide_t'(req.skew[lane]) + floor_div(wide_t'(ways) * partial * (wide_t'(1) << 20) +
                                               sum / 2, sum) - wide_t'(offset) * (wide_t'(1) << 20);
  endfunction

  // The held pair that an event forms from the base must be the clamp of the unsaturated t, for
  // every moved lane and every code and step, so the base is checked through d' and not alone.
  function automatic void check_held(string name, solve_result_t got);
    int unsigned ways = ways_of(req.mode);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      int unsigned g = lane / ways;
      wide_t total;
      wide_t moved;
      wide_t from_base;
      wide_t from_total;
      if (!group_present(req.mode, req.groups, g) || !got.valid[g]) continue;
      if (lane % ways == int'(req.est_ref) % ways) continue;
      total = full_total(lane);
      moved = (wide_t'(got.code[lane]) - wide_t'(req.code[lane])) * wide_t'(req.step[lane]);
      from_base = clamp(wide_t'(got.base[lane]) - moved, -31457, 31457);
      from_total = clamp(total - moved, -31457, 31457);
      held_checked++;
      if (from_base != from_total) begin
        fail($sformatf(
             "%s: lane %0d held d' %0d from the base %0d, %0d from t = %0d (code %0d to %0d, step %0d)",
             name,
             lane,
             from_base,
             wide_t'(got.base[lane]),
             from_total,
             total,
             req.code[lane],
             got.code[lane],
             req.step[lane]
             ));
      end
    end
  endfunction

  // A planned range case must also see the range flag of group 0 without a rail in the model.
  task automatic run_case(string name, bit show, bit planned_range = 1'b0);
    solve_result_t expected = model_solve(req, msd);
    int unsigned cycles = 1;  // start is high in cycle 0
    bit dual = req.mode == MODE_DUAL;
    logic [1:0] contention = track_load == 0 ? 2'd0 : track_load <= 30 ? 2'd1 : 2'd2;
    req.start = 1'b1;
    @(posedge clk);
    #0.1ns;
    req.start = 1'b0;
    while (!result.done && cycles < TIMEOUT) begin
      @(posedge clk);
      #0.1ns;
      cycles++;
    end
    // done was seen in the cycle that ended at the last edge
    cases++;
    if (cycles >= TIMEOUT) begin
      fail($sformatf("%s: no done", name));
      return;
    end
    @(negedge clk);
    if (cycles > worst_cycles[dual][contention]) worst_cycles[dual][contention] = cycles;
    // The heavy tracker load is a stress of the arbitration only, far above what the tracker asks.
    if (cycles > DEADLINE && track_load <= 30) begin
      fail($sformatf(
           "%s: done %0d cycles after start, the schedule allows %0d", name, cycles, DEADLINE));
    end
    expected.done = 1'b0;
    if (planned_range && (expected.range != 2'b01 || expected.rail != 2'b00)) begin
      fail($sformatf(
           "%s: the model gives range %b rail %b, the case is not as planned",
           name,
           expected.range,
           expected.rail
           ));
    end
    begin
      solve_result_t got = result;
      got.done = 1'b0;
      check_held(name, got);
      if (got != expected) begin
        fail($sformatf("%s: result differs from the model", name));
        $display("  valid %b/%b range %b/%b rail %b/%b clamps %0d/%0d", got.valid, expected.valid,
                 got.range, expected.range, got.rail, expected.rail, got.clamps, expected.clamps);
        for (int unsigned l = 0; l < LANES; l++) begin
          if (got.estimate[l] != expected.estimate[l] || got.code[l] != expected.code[l] ||
              got.base[l] != expected.base[l]) begin
            $display("  lane %0d: s %0d/%0d code %0d/%0d base %0d/%0d", l, got.estimate[l],
                     expected.estimate[l], got.code[l], expected.code[l], got.base[l],
                     expected.base[l]);
          end
        end
      end
    end
    if (show) begin
      $display("%s: %0d cycles, valid %b, clamps %0d", name, cycles, result.valid, result.clamps);
    end
  endtask

  // C of a tone for the pair ending on each channel, 2^b times the mean square difference
  task automatic tone_msd(int unsigned group, int unsigned ways, real skews[], real freq,
                          real amplitude, int unsigned block_log2);
    for (int unsigned c = 0; c < ways; c++) begin
      real spacing = 1.0 + skews[c] - skews[(c+ways-1)%ways];
      real mean = amplitude * amplitude * (1.0 - $cos(2.0 * PI * freq * spacing));
      msd.msd[group*ways+c][0] = acc_t'(longint'(mean * real'(2 ** block_log2)));
    end
  endtask

  function automatic void base_request(mode_e mode, logic [GROUPS-1:0] groups);
    req = '0;
    req.mode = mode;
    req.groups = groups;
    req.block_log2 = 5'd11;
    req.step = {LANES{STEP_RESET}};
    req.code = {LANES{TRIM_RESET}};
  endfunction

  // Experiment 1 is 4-way with a tone at 0.1 fs, skews of 0, -0.06, 0.06 and 0.03 Ts and a block of
  // 2^11 frames.
  // Both groups carry it, solved against channel 0 and then against channel 1.
  task automatic experiment1();
    real skews[] = '{0.0, -0.06, 0.06, 0.03};
    real table1[] = '{0.0, -0.0577, 0.0595, 0.0307};
    real theory[4];
    real roots[4];
    real sum = 0.0;
    real partial = 0.0;
    msd = '0;
    base_request(MODE_DUAL, 2'b11);
    tone_msd(0, 4, skews, 0.1, 8000.0, 11);
    tone_msd(1, 4, skews, 0.1, 8000.0, 11);
    theory[0] = 0.0;
    for (int unsigned c = 0; c < 4; c++) begin
      roots[c] = $sqrt(1.0 - $cos(2.0 * PI * 0.1 * (1.0 + skews[c] - skews[(c+3)%4])));
      sum += roots[c];
    end
    for (int unsigned m = 1; m < 4; m++) begin
      partial += roots[m];
      theory[m] = 4.0 * partial / sum - real'(m);
    end
    run_case("experiment 1", 1'b1);
    $display("Experiment 1 (Ts)    ADC 1    ADC 2    ADC 3");
    $display("  Table I         %8.4f %8.4f %8.4f", table1[1], table1[2], table1[3]);
    $display("  eq. (9), real   %8.4f %8.4f %8.4f", theory[1], theory[2], theory[3]);
    $display("  RTL group 0     %s %s %s", ts(result.estimate[1]), ts(result.estimate[2]), ts(
             result.estimate[3]));
    $display("  RTL group 1     %s %s %s", ts(result.estimate[5]), ts(result.estimate[6]), ts(
             result.estimate[7]));
    for (int unsigned g = 0; g < 2; g++) begin
      for (int unsigned m = 1; m < 4; m++) begin
        real got = real'(result.estimate[4*g+m]) / TS;
        if (got - theory[m] > 2e-6 || theory[m] - got > 2e-6) begin
          fail($sformatf("experiment 1: ADC %0d estimate %f, eq. (9) gives %f", m, got, theory[m]));
        end
        if (got - table1[m] > 0.003 || table1[m] - got > 0.003) begin
          fail($sformatf(
               "experiment 1: ADC %0d estimate %f is more than 0.003 Ts from Table I", m, got));
        end
      end
    end

    req.est_ref = lane_idx_t'(5);  // channel 1 of each group
    run_case("experiment 1, reference ADC 1", 1'b1);
    for (int unsigned l = 0; l < 8; l++) begin
      real expected = theory[l%4] - theory[1];
      real got = real'(result.estimate[l]) / TS;
      if (got - expected > 4e-6 || expected - got > 4e-6) begin
        fail($sformatf("experiment 1: lane %0d against ADC 1 is %f, expected %f", l, got, expected
             ));
      end
    end
  endtask

  // Tone with random skews in either mode, against the real-valued eq. (9)
  task automatic tone_case(mode_e mode);
    int unsigned ways = mode == MODE_DUAL ? LANES / 2 : LANES;
    int unsigned groups = mode == MODE_DUAL ? 2 : 1;
    msd = '0;
    base_request(mode, 2'b11);
    req.recursive = 1'b1;
    req.est_ref   = lane_idx_t'($urandom_range(LANES - 1));
    for (int unsigned g = 0; g < groups; g++) begin
      real skews[] = new[ways];
      real roots[] = new[ways];
      real sum = 0.0;
      int unsigned reference = int'(req.est_ref) % ways;
      foreach (skews[c]) skews[c] = (real'($urandom_range(1200)) - 600.0) / 10000.0;
      tone_msd(g, ways, skews, 0.02 + real'($urandom_range(200)) / 1000.0, 12000.0, 16);
      foreach (roots[c]) begin
        roots[c] = $sqrt(real'(msd.msd[g*ways+c][0]));
        sum += roots[c];
      end
      run_case($sformatf("tone, %0d-way", ways), 1'b0);
      for (int unsigned m = 0; m < ways; m++) begin
        real partial = 0.0;
        int unsigned offset = (m + ways - reference) % ways;
        real theory;
        real got = real'(result.estimate[g*ways+m]) / TS;
        for (int unsigned i = 1; i <= offset; i++) partial += roots[(reference+i)%ways];
        theory = real'(ways) * partial / sum - real'(offset);
        if (got - theory > 1e-5 || theory - got > 1e-5) begin
          fail($sformatf(
               "tone %0d-way: channel %0d estimate %f, eq. (9) gives %f", ways, m, got, theory));
        end
      end
    end
  endtask

  // Roots r(m) = 2^20 except x 2^20 on channel 1, so that s(1) = (K - 1)(x - 1) / (K - 1 + x) Ts
  // lies one and a half steps of 65535 from zero. The pass then moves one code and holds
  // d' beyond +-31457 on one side only, without any code at a rail.
  task automatic range_case(mode_e mode, real skew);
    int unsigned ways = mode == MODE_DUAL ? LANES / 2 : LANES;
    real ratio = real'(ways - 1) * (1.0 + skew) / (real'(ways - 1) - skew);
    msd = '0;
    base_request(mode, 2'b01);
    req.step = {LANES{16'hffff}};
    req.recursive = 1'b1;
    for (int unsigned c = 0; c < ways; c++) begin
      real root = c == 1 ? ratio * 1048576.0 : 1048576.0;
      msd.msd[c][0] = acc_t'(longint'(root * root));
    end
    run_case($sformatf("range case, s(1) = %f Ts", skew), 1'b0, 1'b1);
  endtask

  // Single mode, reference 0, C = 1,000,000 except 2,829,124 on channel 1, every step 8192. Lane 1
  // has t above 2^19 (576584 at M = 8), moves to code 127 and must hold d' = +31457.
  task automatic wide_base_case();
    msd = '0;
    base_request(MODE_SINGLE, 2'b01);
    req.block_log2 = 5'd13;
    req.step = {LANES{16'd8192}};
    for (int unsigned c = 0; c < LANES; c++) msd.msd[c][0] = acc_t'(c == 1 ? 2829124 : 1000000);
    msd.count = '1;
    msd.valid = '1;
    run_case("wide base", 1'b1);
    if (full_total(1) < (1 << 19) || result.code[1] != 7'd127) begin
      fail($sformatf("wide base: lane 1 t %0d code %0d, the case expects t above 2^19 and code 127",
                     full_total(1), result.code[1]));
    end
  endtask

  // Steps of 32768 to 65535 and one pair far above the others, so that t of most lanes lies
  // beyond half a sample and many codes reach a rail
  function automatic void dominated_request();
    int unsigned ways;
    random_request();
    req.sigma2 = $urandom_range(1) != 0 ? '0 : 32'($urandom_range(4000));
    ways = ways_of(req.mode);
    for (int unsigned l = 0; l < LANES; l++) begin
      req.step[l] = $urandom_range(3) == 0 ? 16'hffff : trim_step_t'($urandom_range(65535, 32768));
      msd.msd[l][0] = acc_t'($urandom_range(4000000, 250000));
    end
    for (int unsigned g = 0; g < LANES / ways; g++) begin  // groups present in the mode
      int unsigned lane = g * ways + $urandom_range(ways - 1);
      msd.msd[lane][0] = acc_t'({$urandom(), $urandom()} >> $urandom_range(40, 20));
    end
  endfunction

  function automatic acc_t random_msd();
    unique case ($urandom_range(
        3
    ))
      0: return acc_t'({$urandom(), $urandom()} >> $urandom_range(63, 16));
      1: return acc_t'($urandom_range(1000));
      default: return acc_t'({$urandom(), $urandom()} >> $urandom_range(40, 16));
    endcase
  endfunction

  function automatic void random_request();
    int unsigned noise = $urandom_range(3);
    msd = '0;
    req = '0;
    req.mode = $urandom_range(1) != 0 ? MODE_DUAL : MODE_SINGLE;
    req.groups = GROUPS'($urandom_range(3));
    if ($urandom_range(9) != 0 && req.groups == '0) req.groups = 2'b01;
    req.recursive = 1'($urandom_range(1));
    req.block_log2 = 5'($urandom_range(BLOCK_LOG2_MAX, BLOCK_LOG2_MIN));
    req.sigma2 = noise == 0 ? '0 : noise == 1 ? 32'($urandom_range(4000)) :
        noise == 2 ? $urandom() >> $urandom_range(31) : $urandom();
    req.est_ref = lane_idx_t'($urandom_range(LANES - 1));
    for (int unsigned l = 0; l < LANES; l++) begin
      int unsigned step = $urandom_range(7);
      msd.msd[l][0] = random_msd();
      msd.msd[l][1] = acc_t'({$urandom(), $urandom()});
      msd.msd[l][2] = acc_t'({$urandom(), $urandom()});
      req.skew[l] = skew_t'($urandom_range(2 * 31457) - 31457);
      req.code[l] = trim_code_t'($urandom_range(127));
      req.step[l] = step == 0 ? trim_step_t'($urandom_range(64, 1)) :
          step == 1 ? '1 : trim_step_t'($urandom_range(65535, 1888));
    end
    // A group whose MSDs all fall below the noise term has no result.
    if ($urandom_range(15) == 0) begin
      for (int unsigned l = 0; l < LANES; l++) msd.msd[l][0] = acc_t'($urandom_range(100));
      req.sigma2 = 32'd1000;
    end
    msd.count = '1;
    msd.valid = '1;
  endfunction

  // Reset in the middle of a pass, then a pass that starts in the first cycle after the reset
  task automatic reset_case(int unsigned index);
    random_request();
    req.start = 1'b1;
    @(posedge clk);
    #0.1ns;
    req.start = 1'b0;
    repeat ($urandom_range(DEADLINE)) @(posedge clk);
    #0.1ns;
    rst_ni = 1'b0;
    track_expected.delete();
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #0.1ns;
    rst_ni = 1'b1;
    random_request();
    run_case($sformatf("pass after reset %0d", index), 1'b0);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    track_load = 0;
    req = '0;
    msd = '0;
    rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    #0.1ns;
    rst_ni = 1'b1;
    repeat (2) @(posedge clk);
    #0.1ns;

`ifdef TIC_SMALL
    experiment1();
`endif
    range_case(MODE_SINGLE, -0.093);
    range_case(MODE_SINGLE, 0.093);
    range_case(MODE_DUAL, -0.093);
    range_case(MODE_DUAL, 0.093);
    wide_base_case();
    for (int unsigned i = 0; i < 100; i++) begin
      dominated_request();
      run_case($sformatf("dominated case %0d", i), 1'b0);
    end
    repeat (3) tone_case(MODE_SINGLE);
    repeat (3) tone_case(MODE_DUAL);
    for (int unsigned i = 0; i < RANDOM_CASES; i++) begin
      track_load = (i % 3 == 0) ? 0 : (i % 3 == 1) ? 30 : 70;
      if (i % 20 == 19) begin
        reset_case(i);
      end else begin
        random_request();
        run_case($sformatf("random case %0d", i), 1'b0);
      end
      repeat ($urandom_range(3)) @(posedge clk);
      #0.1ns;
    end
    track_load = 0;
    repeat (40) @(posedge clk);

    if (track_expected.size() != 0) begin
      fail($sformatf("%0d tracker requests without a response", track_expected.size()));
    end
    $display(
        "tic_solve_tb (M = %0d): %0d passes, %0d held pairs and %0d tracker divisions checked, %0d errors",
        LANES, cases, held_checked, track_checked, errors);
    $display("  cycles from start to done, schedule allows %0d:", DEADLINE);
    $display("    K = %0d: alone %0d, tracker load 30%% %0d, 70%% %0d", LANES, worst_cycles[0][0],
             worst_cycles[0][1], worst_cycles[0][2]);
    $display("    2 x K = %0d: alone %0d, tracker load 30%% %0d, 70%% %0d", LANES / 2,
             worst_cycles[1][0], worst_cycles[1][1], worst_cycles[1][2]);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
