module tic_offgain_tb;
  import tic_pkg::*;

  // The run is in the cycle after edge E + CAL_DECIDE, and results stand from edge E + CAL_WRITE - 8.
  localparam int unsigned RESULT_CYCLE = CAL_WRITE - 8 - CAL_DECIDE;

  typedef logic signed [127:0] big_t;
  typedef longint acc_model_t[LANES];

  logic                       clk;
  logic                       rst_n;

  // integrated unit
  ingest_frame_t              frame;
  coef_set_t      [BANKS-1:0] bank;
  corr_frame_t                frame_out;
  tap_terms_t                 terms;
  qual_decision_t             decision;
  og_run_t                    run;
  coef_set_t                  work;
  og_state_t                  state;
  og_state_t                  snapshot;
  og_result_t                 result;

  // loop alone
  og_run_t                    loop_run;
  coef_set_t                  loop_work;
  og_state_t                  loop_state;
  og_result_t                 loop_result;

  int                         errors = 0;
  int                         checks_run = 0;
  int                         runs_checked = 0;
  int                         ties_offset = 0;
  int                         ties_gain = 0;
  int                         clamps_offset = 0;
  int                         clamps_gain = 0;
  int                         clamps_delta = 0;
  int                         latest_write = 0;

  tic_offgain dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .frame_i   (frame),
      .bank_i    (bank),
      .frame_o   (frame_out),
      .terms_i   (terms),
      .decision_i(decision),
      .run_i     (run),
      .work_i    (work),
      .state_o   (state),
      .snapshot_o(snapshot),
      .result_o  (result)
  );

  tic_og_loop loop_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (loop_run),
      .work_i  (loop_work),
      .state_i (loop_state),
      .result_o(loop_result)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic check(input logic condition, input string what);
    checks_run++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR %0t: %s", $time, what);
    end
  endtask

  function automatic int lane_group(input int lane, input mode_e mode);
    return (mode == MODE_DUAL && lane >= LANES / 2) ? 1 : 0;
  endfunction

  // ESTIMATOR MODEL
  // S <- S - (S >> k) + (x << (16 - k)) for k <= 16, S - (S >> k) + ((x + 2^(k-17)) >> (k - 16))
  // above, in 48 bits, with logical shifts for P and arithmetic shifts for A.
  function automatic longint wrap_unsigned(input longint value);
    return value & ((longint'(1) << ACC_W) - 1);
  endfunction

  function automatic longint wrap_signed(input longint value);
    longint masked = wrap_unsigned(value);
    return masked >= (longint'(1) << (ACC_W - 1)) ? masked - (longint'(1) << ACC_W) : masked;
  endfunction

  function automatic longint step_power(input longint s, input longint x, input int k);
    longint scaled = k <= 16 ? x << (16 - k) : (x + (longint'(1) << (k - 17))) >> (k - 16);
    return wrap_unsigned(s - (s >> k) + scaled);
  endfunction

  function automatic longint step_mean(input longint s, input longint x, input int k);
    longint scaled = k <= 16 ? x * (longint'(1) << (16 - k)) :
        (x + (longint'(1) << (k - 17))) >>> (k - 16);
    return wrap_signed(s - (s >>> k) + scaled);
  endfunction

  acc_model_t power_live, power_commit, mean_live, mean_commit;
  acc_model_t power_held, mean_held;  // committed as the last decision left it

  task automatic model_clear();
    foreach (power_live[lane]) begin
      power_live[lane]   = 0;
      power_commit[lane] = 0;
      mean_live[lane]    = 0;
      mean_commit[lane]  = 0;
    end
  endtask

  task automatic model_reset();
    model_clear();
    foreach (power_held[lane]) begin
      power_held[lane] = 0;
      mean_held[lane]  = 0;
    end
  endtask

  // The estimators take the terms of a slot one edge after the cycle that shows them, together
  // with the decision of that cycle: restart clear, update, then the decision.
  tap_terms_t taken;
  mode_e      decision_mode;  // of the last slot, for the loop runs

  task automatic model_cycle(input tap_terms_t t, input qual_decision_t d);
    if (t.update && t.restart) model_clear();
    if (t.update) begin
      foreach (power_live[lane]) begin
        if (t.eligible[lane_group(lane, t.mode)]) begin
          power_live[lane] = step_power(power_live[lane], longint'(t.zz[lane]), int'(t.beta_k));
          mean_live[lane]  = step_mean(mean_live[lane], longint'(t.z[lane]), int'(t.beta_k));
        end
      end
    end
    if (d.decide) begin
      check(!(t.update && t.restart), "testbench decision with a restart");
      foreach (power_live[lane]) begin
        if (d.pass[lane_group(lane, t.mode)]) begin
          power_commit[lane] = power_live[lane];
          mean_commit[lane]  = mean_live[lane];
          power_held[lane]   = power_live[lane];
          mean_held[lane]    = mean_live[lane];
        end else begin
          power_live[lane] = power_commit[lane];
          mean_live[lane]  = mean_commit[lane];
        end
      end
    end
  endtask

  function automatic og_state_t model_state();
    og_state_t s;
    foreach (power_held[lane]) begin
      s.power[lane] = acc_t'(power_held[lane]);
      s.mean[lane]  = acc_signed_t'(mean_held[lane]);
    end
    return s;
  endfunction

  function automatic og_state_t model_snapshot();
    og_state_t s;
    foreach (power_commit[lane]) begin
      s.power[lane] = acc_t'(power_commit[lane]);
      s.mean[lane]  = acc_signed_t'(mean_commit[lane]);
    end
    return s;
  endfunction

  // LOOP MODEL
  function automatic big_t rne16(input big_t value);
    big_t quotient, remainder;
    quotient  = value >>> 16;
    remainder = value - quotient * 65536;
    if (remainder > 32768) return quotient + 1;
    if (remainder == 32768) return quotient + (quotient & 1);
    return quotient;
  endfunction

  function automatic big_t clamp(input big_t value, input big_t low, input big_t high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic og_result_t loop_model(input og_state_t s, input coef_set_t w,
                                            input og_run_t r, input logic count = 1'b0);
    og_result_t result;
    int         k_size = r.mode == MODE_DUAL ? LANES / 2 : LANES;
    int         kappa = r.mode == MODE_DUAL ? $clog2(LANES) - 1 : $clog2(LANES);
    result = '0;
    for (int group = 0; group < (r.mode == MODE_DUAL ? 2 : 1); group++) begin
      big_t sum_a = 0, sum_p = 0, sum_o = 0, sum_g = 0, power_mean;
      int lambda;
      if (!r.groups[group]) continue;
      for (int c = 0; c < k_size; c++) begin
        int lane = group * k_size + c;
        sum_a += big_t'(s.mean[lane]);
        sum_p += big_t'(s.power[lane]);
        sum_o += big_t'(w[lane].offset);
        sum_g += big_t'(w[lane].gain);
      end
      power_mean = sum_p >> kappa;
      lambda = 0;
      for (int position = 0; position < 127; position++) begin
        if (power_mean >= (big_t'(1) << position)) lambda = position;
      end
      for (int c = 0; c < k_size; c++) begin
        int lane = group * k_size + c;
        big_t e, offset_delta, offset_new, f, q, gain_delta, gain_new;
        int h;
        e = big_t'(s.mean[lane]) - (sum_a >>> kappa);
        offset_delta = (e >>> r.offset_shift) - sum_o * (big_t'(1) << (12 - kappa));
        offset_new = big_t'(w[lane].offset) + rne16(offset_delta);
        if (count && offset_delta[15:0] == 16'h8000) ties_offset++;
        if (count && (offset_new > 2047 || offset_new < -2048)) clamps_offset++;
        offset_new = clamp(offset_new, -2048, 2047);
        if (power_mean == 0) begin
          gain_new = big_t'(w[lane].gain);
        end else begin
          f = big_t'(s.power[lane]) - power_mean;
          h = lambda + int'(r.gain_shift[group]) - 33;
          q = h >= 0 ? f >>> h : f * (big_t'(1) << -h);
          gain_delta = -q - sum_g * (big_t'(1) << (12 - kappa));
          if (count && (gain_delta > (big_t'(1) << 33) || gain_delta < -(big_t'(1) << 33)))
            clamps_delta++;
          gain_delta = clamp(gain_delta, -(big_t'(1) << 33), big_t'(1) << 33);
          if (count && gain_delta[15:0] == 16'h8000) ties_gain++;
          gain_new = big_t'(w[lane].gain) + rne16(gain_delta);
          if (count && (gain_new > 32767 || gain_new < -32768)) clamps_gain++;
          gain_new = clamp(gain_new, -32768, 32767);
        end
        result.valid[lane]  = 1'b1;
        result.offset[lane] = offset_t'(offset_new);
        result.gain[lane]   = gain_t'(gain_new);
      end
    end
    return result;
  endfunction

  function automatic coef_set_t random_work(input int style);
    coef_set_t w;
    foreach (w[lane]) begin
      w[lane].skew = skew_t'($urandom);
      w[lane].esq  = esq_t'($urandom);
      unique case (style)
        0: begin
          w[lane].offset = offset_t'($urandom);
          w[lane].gain   = gain_t'($urandom);
        end
        1: begin
          w[lane].offset = $urandom % 2 == 1 ? offset_t'(2047 - $urandom % 4) :
              offset_t'(-2048 + $urandom % 4);
          w[lane].gain = $urandom % 2 == 1 ? gain_t'(32767 - $urandom % 4) :
              gain_t'(-32768 + $urandom % 4);
        end
        default: begin
          w[lane].offset = offset_t'($signed($urandom % 64) - 32);
          w[lane].gain   = gain_t'($signed($urandom % 2048) - 1024);
        end
      endcase
    end
    return w;
  endfunction

  // LOOP ALONE
  // Results must stand from RESULT_CYCLE cycles after the run and stay until the next run.
  task automatic loop_case(input og_state_t s, input coef_set_t w, input og_run_t r);
    og_result_t expected;
    og_result_t previous;
    expected = loop_model(s, w, r, 1'b1);
    loop_state = s;
    loop_work = w;
    loop_run = r;
    loop_run.run = 1'b1;
    @(negedge clk);
    loop_run.run = 1'b0;
    loop_work = random_work(0);  // sampled at the run only
    previous = loop_result;
    for (int cycle = 1; cycle <= RESULT_CYCLE + 6; cycle++) begin
      if (loop_result != previous && cycle > latest_write) latest_write = cycle;
      previous = loop_result;
      if (cycle >= RESULT_CYCLE) begin
        check(loop_result === expected, $sformatf("loop result %0d cycles after the run", cycle));
      end
      @(negedge clk);
    end
    runs_checked++;
  endtask

  function automatic og_run_t random_run(input mode_e mode);
    og_run_t r;
    r.run          = 1'b0;
    r.mode         = mode;
    r.groups       = 2'($urandom);
    r.offset_shift = 4'($urandom);
    for (int g = 0; g < GROUPS; g++) r.gain_shift[g] = 4'($urandom);
    return r;
  endfunction

  task automatic loop_tests(input int count);
    for (int index = 0; index < count; index++) begin
      og_state_t s;
      coef_set_t w;
      og_run_t   r;
      mode_e     mode = mode_e'($urandom % 2);
      int        k_size = mode == MODE_DUAL ? LANES / 2 : LANES;
      int        kappa = mode == MODE_DUAL ? $clog2(LANES) - 1 : $clog2(LANES);
      int        style = index % 7;
      r = random_run(mode);
      w = random_work(index % 3);
      foreach (s.power[lane]) begin
        s.power[lane] = acc_t'({$urandom, $urandom} >> ($urandom % 49));
        s.mean[lane]  = acc_signed_t'($signed({$urandom, $urandom}) >>> ($urandom % 48));
      end
      unique case (style)
        1: begin
          // offset ties: A(c) = 2^15 m(c) with the group sum of m a multiple of K, no leakage
          r.offset_shift = '0;
          for (int group = 0; group < 2; group++) begin
            int sum_m = 0;
            for (int c = 0; c < k_size; c++) begin
              int lane = (group * k_size + c) % LANES;
              int m = int'($urandom % 2001) - 1000;
              if (c == k_size - 1) m = -sum_m + k_size * int'($urandom % 7);
              sum_m += m;
              s.mean[lane] = acc_signed_t'(longint'(m) * 32768);
              w[lane].offset = c == 0 ? offset_t'((1 << (4 + kappa)) * (int'($urandom % 3) - 1)) : '0;
            end
          end
        end
        2: begin
          // gain ties: lambda = 18 with GAIN_SHIFT 0 gives q = f 2^15, and no leakage
          r.gain_shift = '0;
          foreach (s.power[lane]) begin
            int unsigned spread = $urandom % 200000;
            s.power[lane] = acc_t'(262144) + acc_t'(spread);
            w[lane].gain  = '0;
          end
        end
        3: begin
          // every clamp: large deviations against rails
          w = random_work(1);
          for (int g = 0; g < GROUPS; g++) r.gain_shift[g] = 4'($urandom % 3);
          foreach (s.power[lane]) begin
            s.power[lane] = $urandom % 3 == 0 ? '0 : acc_t'({$urandom, $urandom} >> 20);
            s.mean[lane]  = acc_signed_t'($signed({$urandom, $urandom}) >>> 20);
          end
        end
        4: begin
          // zero mean power leaves the gains as they are
          foreach (s.power[lane]) s.power[lane] = '0;
        end
        5: begin
          // Pm of 1, the largest left shift, and the largest Pm, the largest right shift
          r.gain_shift = {GROUPS{index % 2 == 1 ? 4'd0 : 4'd15}};
          foreach (s.power[lane]) begin
            int unsigned tiny = $urandom % 3;
            int unsigned below = $urandom % 1000;
            s.power[lane] = index % 2 == 1 ? acc_t'(tiny) : ~acc_t'(below);
          end
        end
        6: begin
          // extreme states
          foreach (s.power[lane]) begin
            s.power[lane] = $urandom % 2 == 1 ? '1 : '0;
            s.mean[lane]  = $urandom % 2 == 1 ? {1'b0, {(ACC_W - 1) {1'b1}}} : {1'b1, {(ACC_W - 1) {1'b0}}};
          end
        end
        default: ;
      endcase
      loop_case(s, w, r);
    end
    $display("loop alone: %0d runs, ties offset %0d gain %0d, clamps offset %0d gain %0d delta %0d",
             count, ties_offset, ties_gain, clamps_offset, clamps_gain, clamps_delta);
    $display("loop alone: last result change %0d cycles after the run, results checked from %0d",
             latest_write, RESULT_CYCLE);
    check(ties_offset > 0 && ties_gain > 0, "loop tests must reach rounding ties");
    check(clamps_offset > 0 && clamps_gain > 0 && clamps_delta > 0, "loop tests must reach clamps");
  endtask

  // INTEGRATED ESTIMATORS AND LOOPS
  // Windows of slots, each decided early in the next window, and loop runs after the decisions.
  mode_e      mode;
  int         beta_k;
  int         cycle_count;
  og_result_t run_expected;
  int         run_cycle = -1000;

  task automatic tap_cycle(input logic restart, input logic eligible_allowed, input int z_style,
                           input qual_decision_t d, input logic do_run);
    tap_terms_t t;
    t = '0;
    t.update = $urandom % 20 != 0 || restart;
    t.restart = restart;
    t.mode = mode;
    t.beta_k = 5'(beta_k);
    t.eligible = eligible_allowed ? 2'($urandom % 4 != 0 ? 3 : $urandom) : '0;
    if (mode == MODE_SINGLE && eligible_allowed) t.eligible[1] = 1'($urandom);
    foreach (t.z[lane]) begin
      unique case (z_style)
        0: t.z[lane] = sample_t'($urandom);
        1: t.z[lane] = sample_t'($signed($urandom % 4001) - 2000 + 500 * (lane % 5));
        2: t.z[lane] = $urandom % 2 == 1 ? 16'sh7fff : -16'sh8000;
        default: t.z[lane] = sample_t'($signed($urandom % 17) - 8);
      endcase
      t.zz[lane] = POWER_SQ_W'(int'(t.z[lane]) * int'(t.z[lane]));
    end
    terms = t;
    decision = d;
    run = '0;
    if (do_run) begin
      run = random_run(decision_mode);
      run.run = 1'b1;
      work = random_work($urandom % 3);
    end
    #0.1;
    // the committed state after the previous edges
    check(state === model_state(), $sformatf("held state at cycle %0d", cycle_count));
    check(snapshot === model_snapshot(), $sformatf("committed state at cycle %0d", cycle_count));
    if (cycle_count - run_cycle >= RESULT_CYCLE) begin
      check(result === run_expected, $sformatf(
            "loop result %0d cycles after the run", cycle_count - run_cycle));
    end
    if (do_run) begin
      run_expected = loop_model(model_state(), work, run);
      run_cycle    = cycle_count;
      runs_checked++;
    end
    model_cycle(taken, d);
    taken = t;
    if (t.update) decision_mode = t.mode;
    @(negedge clk);
    cycle_count++;
    run  = '0;
    work = random_work(0);
  endtask

  task automatic window_tests(input int windows);
    logic        pending;
    logic  [1:0] pending_pass;
    mode_e       pending_mode;
    int restarts = 0, decisions = 0, passes = 0;
    int runs_before = runs_checked;
    pending = 1'b0;
    for (int index = 0; index < windows; index++) begin
      int   length = 120 + $urandom % 80;
      logic restart = $urandom % 6 == 0;
      logic cut = $urandom % 8 == 0;
      int   decide_slot = $urandom % 4 == 0 ? 0 : 5 + $urandom % 25;
      int   z_style = $urandom % 4;
      int   k_pick = $urandom % 6;
      beta_k = k_pick == 0 ? 16 : k_pick == 1 ? 17 : k_pick == 2 ? 20 : k_pick == 3 ? 4 :
          4 + $urandom % 17;
      if (restart) begin
        restarts++;
        if ($urandom % 2 == 1) mode = mode_e'(~mode);
      end
      for (int slot = 0; slot < length; slot++) begin
        qual_decision_t d;
        logic           do_run;
        d = '0;
        do_run = 1'b0;
        if (pending && slot == decide_slot) begin
          d.decide = 1'b1;
          d.pass   = pending_pass;
          pending  = 1'b0;
          decisions++;
          passes += int'(pending_pass != '0);
          do_run = $urandom % 4 != 0;
        end
        tap_cycle(restart && slot == 0, !(restart && slot == 0), z_style, d, 1'b0);
        if (do_run) begin
          tap_cycle(1'b0, 1'b0, z_style, '0, 1'b1);
          slot++;
        end
        if (cut && slot == length - 10) begin
          // the next window starts with a restart and this one is never decided
          break;
        end
      end
      if (!cut) begin
        pending      = 1'b1;
        pending_mode = mode;
        pending_pass = {mode == MODE_DUAL && $urandom % 3 != 0, $urandom % 3 != 0};
      end else begin
        pending = 1'b0;
        restarts++;
        tap_cycle(1'b1, 1'b0, 0, '0, 1'b0);
      end
    end
    $display("estimator windows: %0d, restarts %0d, decisions %0d with a pass %0d, loop runs %0d",
             windows, restarts, decisions, passes, runs_checked - runs_before);
  endtask

  // RESET IN FLIGHT
  task automatic reset_in_flight();
    qual_decision_t d;
    d = '0;
    for (int slot = 0; slot < 40; slot++) tap_cycle(1'b0, 1'b1, 0, d, 1'b0);
    d.decide = 1'b1;
    d.pass   = 2'b11;
    tap_cycle(1'b0, 1'b0, 0, d, 1'b0);
    tap_cycle(1'b0, 1'b0, 0, '0, 1'b1);
    repeat (10) tap_cycle(1'b0, 1'b0, 0, '0, 1'b0);
    rst_n = 1'b0;
    @(negedge clk);
    check(state === '0 && snapshot === '0 && result === '0,
          "state and result at reset values during reset");
    rst_n = 1'b1;
    model_reset();
    taken = '0;
    run_cycle = -1000;
    run_expected = '0;
    decision_mode = MODE_SINGLE;
    repeat (RESULT_CYCLE) tap_cycle(1'b0, 1'b0, 0, '0, 1'b0);
    check(result === '0, "no result after a reset in flight");
    $display("reset in flight done");
  endtask

  initial begin
    int seed, windows, loops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("windows=%d", windows)) windows = 200;
    if (!$value$plusargs("loops=%d", loops)) loops = 700;
    void'($urandom(seed));
    rst_n = 1'b0;
    frame = '0;
    bank = '0;
    terms = '0;
    decision = '0;
    run = '0;
    work = '0;
    loop_run = '0;
    loop_work = '0;
    loop_state = '0;
    mode = MODE_SINGLE;
    decision_mode = MODE_SINGLE;
    cycle_count = 0;
    run_expected = '0;
    model_reset();
    taken = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    loop_tests(loops);
    window_tests(windows);
    reset_in_flight();
    $display("tic_offgain_tb LANES=%0d: %0d checks, %0d loop runs, %0d errors", LANES, checks_run,
             runs_checked, errors);
    if (errors != 0) $fatal(1, "tic_offgain_tb FAILED");
    $display("tic_offgain_tb PASSED");
    $finish;
  end

endmodule
