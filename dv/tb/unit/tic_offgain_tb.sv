module tic_offgain_tb;
  import tic_pkg::*;
  import tic_cal_model_pkg::*;

  // The run is in the cycle after edge E + CAL_DECIDE, and results stand from edge E + CAL_WRITE - 8.
  localparam int unsigned RESULT_CYCLE = CAL_WRITE - 8 - CAL_DECIDE;

  typedef longint acc_model_t[LANES];

  logic                        clk;
  logic                        rst_n;

  // integrated unit
  ingest_frame_t               frame;
  coef_set_t      [ BANKS-1:0] bank;
  corr_frame_t                 frame_out;
  tap_terms_t                  terms;
  qual_decision_t              decision;
  og_run_t                     run;
  coef_set_t                   work;
  og_state_t                   snapshot;
  og_result_t                  result;
  logic           [GROUPS-1:0] taken_groups;
  acc_t           [ LANES-1:0] window_power;

  // loop alone
  og_run_t                     loop_run;
  coef_set_t                   loop_work;
  og_win_t                     loop_sums;
  og_result_t                  loop_result;

  int                          errors = 0;
  int                          checks_run = 0;
  int                          runs_checked = 0;
  int                          ties_offset = 0;
  int                          ties_gain = 0;
  int                          rails_offset = 0;
  int                          rails_gain = 0;
  int                          power_zero_runs = 0;
  int                          latest_write = 0;

  tic_offgain dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .frame_i       (frame),
      .bank_i        (bank),
      .frame_o       (frame_out),
      .terms_i       (terms),
      .decision_i    (decision),
      .run_i         (run),
      .work_i        (work),
      .snapshot_o    (snapshot),
      .taken_o       (taken_groups),
      .window_power_o(window_power),
      .result_o      (result)
  );

  tic_og_loop loop_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .run_i   (loop_run),
      .work_i  (loop_work),
      .sums_i  (loop_sums),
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
  endtask

  // The estimators take the terms of a slot one edge after the cycle that shows them, together
  // with the decision of that cycle: restart clear, update, then the decision.
  tap_terms_t taken;
  mode_e      decision_mode;  // of the decided window, for the loop runs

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
        end else begin
          power_live[lane] = power_commit[lane];
          mean_live[lane]  = mean_commit[lane];
        end
      end
    end
  endtask

  function automatic og_state_t model_snapshot();
    og_state_t s;
    foreach (power_commit[lane]) begin
      s.power[lane] = acc_t'(power_commit[lane]);
      s.mean[lane]  = acc_signed_t'(mean_commit[lane]);
    end
    return s;
  endfunction

  // WINDOW SUM MODEL
  // The sums restart on the first slot of every window and take the eligible slots of their group.
  // A decision copies them before the slot shown with it is taken.
  wide_t count_live[GROUPS], count_held[GROUPS], count_prev[GROUPS];
  wide_t sum_z_live[LANES], sum_z_held[LANES], sum_z_prev[LANES];
  wide_t sum_q_live[LANES], sum_q_held[LANES], sum_q_prev[LANES];
  bit held_valid;  // a decision since the last reset, so the held sums are defined

  // Late runs: every decided window is numbered, with the groups that ran on it and those that
  // ran late. A restart is booked on the last window decided before it.
  int window_number;
  logic [GROUPS-1:0] ran_on[int];
  logic [GROUPS-1:0] ran_late_on[int];
  bit restart_after[int];
  int late_runs = 0, late_taken = 0, late_dropped = 0, late_dropped_before = 0;
  bit late_phase;  // the runs of a stretch of windows all have loop shifts of 4 or more
  bit groups_fixed = 1'b0;  // runs take fixed_groups, not a random choice
  logic [GROUPS-1:0] fixed_groups;

  task automatic sums_reset();
    held_valid = 1'b0;
    window_number = 0;
    ran_on.delete();
    ran_late_on.delete();
    restart_after.delete();
    for (int g = 0; g < GROUPS; g++) begin
      count_live[g] = 0;
      count_held[g] = 0;
      count_prev[g] = 0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      sum_z_live[lane] = 0;
      sum_z_held[lane] = 0;
      sum_z_prev[lane] = 0;
      sum_q_live[lane] = 0;
      sum_q_held[lane] = 0;
      sum_q_prev[lane] = 0;
    end
  endtask

  task automatic sums_cycle(input tap_terms_t t, input qual_decision_t d);
    if (d.decide) begin
      held_valid = 1'b1;
      count_prev = count_held;
      sum_z_prev = sum_z_held;
      sum_q_prev = sum_q_held;
      count_held = count_live;
      sum_z_held = sum_z_live;
      sum_q_held = sum_q_live;
      window_number++;
    end
    if (t.update && t.restart) restart_after[window_number] = 1'b1;
    if (t.update && t.first) begin
      for (int g = 0; g < GROUPS; g++) count_live[g] = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        sum_z_live[lane] = 0;
        sum_q_live[lane] = 0;
      end
    end
    if (t.update) begin
      for (int g = 0; g < GROUPS; g++) if (t.eligible[g]) count_live[g]++;
      for (int lane = 0; lane < LANES; lane++) begin
        if (t.eligible[lane_group(lane, t.mode)]) begin
          sum_z_live[lane] += wide_t'(t.z[lane]);
          sum_q_live[lane] += wide_t'(t.zz[lane]);
        end
      end
    end
  endtask

  function automatic logic [GROUPS-1:0] held_taken();
    logic [GROUPS-1:0] groups;
    for (int g = 0; g < GROUPS; g++) groups[g] = count_held[g] != 0;
    return groups;
  endfunction

  // STIMULUS HELPERS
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

  function automatic og_frac_t random_frac();
    int pick = $urandom % 4;
    unique case (pick)
      0: return og_frac_t'(-32768);
      1: return og_frac_t'($signed($urandom % 64) - 32);
      default: return og_frac_t'($urandom);
    endcase
  endfunction

  // so and gs of 1 to 15, the larger of the loop's shift and the ramp level
  function automatic og_shift_t random_shift();
    return $urandom % 4 == 0 ? og_shift_t'(1 + $urandom % 3) : og_shift_t'(1 + $urandom % 15);
  endfunction

  // ro and rg of 257 to 512, with both ends often
  function automatic og_scale_t random_scale();
    unique case ($urandom % 4)
      0: return og_scale_t'(512);
      1: return og_scale_t'(257);
      default: return og_scale_t'(257 + $urandom % 256);
    endcase
  endfunction

  function automatic og_run_t random_run(input mode_e mode, input logic [GROUPS-1:0] allowed);
    og_run_t r;
    r.run    = 1'b0;
    r.mode   = mode;
    r.groups = 2'($urandom) & allowed;
    if (mode == MODE_SINGLE) r.groups[1] = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      r.offset_shift[g] = random_shift();
      r.gain_shift[g]   = random_shift();
      r.offset_scale[g] = random_scale();
      r.gain_scale[g]   = random_scale();
    end
    foreach (r.offset_frac[lane]) begin
      r.offset_frac[lane] = random_frac();
      r.gain_frac[lane]   = random_frac();
    end
    return r;
  endfunction

  function automatic wide_t random_below(input wide_t bound);
    wide_t value = {$urandom, $urandom, $urandom};
    return bound <= 0 ? 0 : value % (bound + 1);
  endfunction

  // LOOP ALONE
  // Results must stand from RESULT_CYCLE cycles after the run and stay until the next run.
  task automatic loop_case(input wide_t count[GROUPS], input wide_t sum_z[LANES],
                           input wide_t sum_q[LANES], input coef_set_t w, input og_run_t r);
    og_result_t expected;
    og_result_t previous;
    expected = model_og_loop(r, w, count, sum_z, sum_q);
    for (int g = 0; g < GROUPS; g++) loop_sums.count[g] = win_count_t'(count[g]);
    for (int lane = 0; lane < LANES; lane++) begin
      loop_sums.mean[lane]  = win_mean_sum_t'(sum_z[lane]);
      loop_sums.power[lane] = win_power_sum_t'(sum_q[lane]);
    end
    loop_work = w;
    loop_run = r;
    loop_run.run = 1'b1;
    @(negedge clk);
    loop_run  = random_run(r.mode, '0);  // sampled at the run only
    loop_work = random_work(0);
    previous  = loop_result;
    for (int cycle = 1; cycle <= RESULT_CYCLE + 6; cycle++) begin
      if (loop_result != previous && cycle > latest_write) latest_write = cycle;
      previous = loop_result;
      if (cycle >= RESULT_CYCLE) begin
        check(loop_result === expected, $sformatf("loop result %0d cycles after the run", cycle));
      end
      @(negedge clk);
    end
    foreach (expected.valid[lane]) begin
      if (!expected.valid[lane]) continue;
      if (expected.offset_frac[lane] == og_frac_t'(-32768)) ties_offset++;
      if (expected.gain_frac[lane] == og_frac_t'(-32768)) ties_gain++;
      if ((expected.offset[lane] == offset_t'(2047) || expected.offset[lane] == offset_t'(-2048)) &&
          expected.offset_frac[lane] == '0)
        rails_offset++;
      if ((expected.gain[lane] == gain_t'(32767) || expected.gain[lane] == gain_t'(-32768)) &&
          expected.gain_frac[lane] == '0)
        rails_gain++;
    end
    runs_checked++;
  endtask

  task automatic loop_tests(input int runs);
    for (int index = 0; index < runs; index++) begin
      wide_t     count                                        [GROUPS];
      wide_t     sum_z                                        [ LANES];
      wide_t     sum_q                                        [ LANES];
      coef_set_t w;
      og_run_t   r;
      mode_e     mode = mode_e'($urandom % 2);
      int        ways = mode == MODE_DUAL ? LANES / 2 : LANES;
      int        style = index % 7;
      r = random_run(mode, '1);
      w = random_work(index % 3);
      for (int g = 0; g < GROUPS; g++) begin
        int pick = $urandom % 5;
        unique case (pick)
          0: count[g] = wide_t'(1) << ($urandom % 17);
          1: count[g] = 1 + $urandom % 300;
          2: count[g] = 65536 - $urandom % 3;
          default: count[g] = 1 + $urandom % 65536;
        endcase
      end
      for (int lane = 0; lane < LANES; lane++) begin
        wide_t n = count[lane_group(lane, mode)];
        sum_z[lane] = random_below(n * 65535) - n * 32768;
        sum_q[lane] = random_below(n * (wide_t'(1) << 30));
        if ($urandom % 3 == 0) sum_q[lane] = sum_q[lane] >> ($urandom % 40);
      end
      unique case (style)
        1: begin
          // ties: equal sums in a group and zero leakage leave X = o 2^16 + fo and Y = g 2^16 + fg
          for (int g = 0; g < GROUPS; g++) begin
            wide_t z = sum_z[g*ways];
            wide_t q = sum_q[g*ways];
            for (int c = 0; c < ways; c++) begin
              int lane = (g * ways + c) % LANES;
              sum_z[lane] = z;
              sum_q[lane] = q;
              w[lane].offset = c % 2 == 0 ? offset_t'(c + 1) : -offset_t'(c);
              w[lane].gain = c % 2 == 0 ? gain_t'(5 * c + 3) : -gain_t'(5 * c - 2);
              r.offset_frac[lane] = og_frac_t'(-32768);
              r.gain_frac[lane] = og_frac_t'(-32768);
            end
          end
        end
        2: begin
          // rails: working set near the rails, large deviations and the largest loop gains
          w = random_work(1);
          for (int g = 0; g < GROUPS; g++) begin
            r.offset_shift[g] = 1;
            r.gain_shift[g] = 1;
            r.offset_scale[g] = 512;
            r.gain_scale[g] = 512;
            count[g] = 1;
          end
          for (int lane = 0; lane < LANES; lane++) begin
            sum_z[lane] = $urandom % 2 == 1 ? 32767 : -32768;
            sum_q[lane] = $urandom % 2 == 1 ? (wide_t'(1) << 30) : $urandom % 4;
          end
        end
        3: begin
          // zero mean power leaves the gains and their fractions as they are
          for (int lane = 0; lane < LANES; lane++) sum_q[lane] = 0;
          power_zero_runs++;
        end
        4: begin
          // Pm of 1 to 3, the largest left shift of f
          for (int lane = 0; lane < LANES; lane++) sum_q[lane] = $urandom % 4;
          for (int g = 0; g < GROUPS; g++) count[g] = 65536;
        end
        5: begin
          // the largest sums
          for (int g = 0; g < GROUPS; g++) count[g] = 65536;
          for (int lane = 0; lane < LANES; lane++) begin
            sum_z[lane] = $urandom % 2 == 1 ? 65536 * 32767 : -65536 * 32768;
            sum_q[lane] = $urandom % 2 == 1 ? (wide_t'(1) << 46) : (wide_t'(1) << 46) - $urandom % 9;
          end
        end
        default: ;
      endcase
      loop_case(count, sum_z, sum_q, w, r);
    end
    $display(
        "loop alone: %0d runs, ties offset %0d gain %0d, rails offset %0d gain %0d, Pm zero %0d",
        runs, ties_offset, ties_gain, rails_offset, rails_gain, power_zero_runs);
    $display("loop alone: last result change %0d cycles after the run, results checked from %0d",
             latest_write, RESULT_CYCLE);
    check(ties_offset > 0 && ties_gain > 0, "loop tests must reach rounding ties");
    check(rails_offset > 0 && rails_gain > 0, "loop tests must reach the rails");
    check(latest_write < RESULT_CYCLE, "loop results must stand by the write-backs");
  endtask

  // INTEGRATED ESTIMATORS, WINDOW SUMS AND LOOPS
  // Windows of slots, each decided on the first slot of the next window, and loop runs on the
  // slot after the decision.
  mode_e      mode;
  int         beta_k;
  int         cycle_count;
  og_result_t run_expected;
  int         run_cycle = -1000;
  int         empty_groups = 0;

  task automatic tap_cycle(input logic first, input logic restart, input logic [GROUPS-1:0] allowed,
                           input int z_style, input qual_decision_t d, input logic do_run);
    tap_terms_t t;
    t = '0;
    t.update = first || $urandom % 20 != 0;
    t.first = first;
    t.restart = restart;
    t.mode = mode;
    t.beta_k = 5'(beta_k);
    t.eligible = allowed & 2'($urandom % 4 != 0 ? 3 : $urandom);
    if (mode == MODE_SINGLE) t.eligible[1] = 1'b0;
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
      run = random_run(decision_mode, held_taken());
      run.run = 1'b1;
      // Late runs often take every group, so that a window has runs on both sides
      if (late_phase && $urandom % 4 != 0) run.groups = held_taken();
      if (groups_fixed) run.groups = fixed_groups;
      for (int g = 0; g < GROUPS && late_phase; g++) begin
        run.offset_shift[g] = og_shift_t'(4 + $urandom % 12);
        run.gain_shift[g]   = og_shift_t'(4 + $urandom % 12);
      end
      work = random_work($urandom % 3);
    end
    #0.1;
    // the committed state and the held sums after the previous edges
    check(snapshot === model_snapshot(), $sformatf("committed state at cycle %0d", cycle_count));
    check(taken_groups === held_taken(), $sformatf("taken groups at cycle %0d", cycle_count));
    for (int lane = 0; lane < LANES && held_valid; lane++) begin
      check(window_power[lane] === acc_t'(sum_q_held[lane]), $sformatf(
            "W2 of lane %0d at cycle %0d", lane, cycle_count));
    end
    if (cycle_count - run_cycle >= RESULT_CYCLE) begin
      check(result === run_expected, $sformatf(
            "loop result %0d cycles after the run", cycle_count - run_cycle));
    end
    if (do_run) begin
      late_run(run, work);
      run_cycle = cycle_count;
      runs_checked++;
    end
    model_cycle(taken, d);
    sums_cycle(t, d);
    taken = t;
    @(negedge clk);
    cycle_count++;
    run  = '0;
    work = random_work(0);
  endtask

  function automatic bit window_ran(input int number, input int g, input bit late);
    if (late) return ran_late_on.exists(number) && ran_late_on[number][g];
    return ran_on.exists(number) && ran_on[number][g];
  endfunction

  function automatic bit restarted_after(input int number);
    return restart_after.exists(number) && restart_after[number];
  endfunction

  // From shifts of 4 on, a group at the read point of window k takes window k - 1, and only when
  // k - 1 ran late, k - 2 ran and no restart came after the last slot of k - 2. Without a waiting
  // window its working set is left as it is.
  task automatic late_run(input og_run_t r, input coef_set_t w);
    og_run_t taken_run = r;
    wide_t count[GROUPS];
    wide_t sum_z[LANES];
    wide_t sum_q[LANES];
    bit take[GROUPS];
    logic [GROUPS-1:0] late_groups;
    int k = window_number;
    for (int g = 0; g < GROUPS; g++) begin
      bit late = r.offset_shift[g] >= 4 && r.gain_shift[g] >= 4;
      bit waits = window_ran(k - 1, g, 1'b1) && !restarted_after(k - 1);
      take[g]  = late && waits && window_ran(k - 2, g, 1'b0) && !restarted_after(k - 2);
      count[g] = take[g] ? count_prev[g] : count_held[g];
      if (late && !take[g]) taken_run.groups[g] = 1'b0;
      if (r.groups[g] && late) begin
        late_runs++;
        if (take[g]) late_taken++;
        else late_dropped++;
        if (waits && !take[g]) late_dropped_before++;
      end
      late_groups[g] = r.groups[g] && late;
    end
    ran_on[k] = r.groups;
    ran_late_on[k] = late_groups;
    for (int lane = 0; lane < LANES; lane++) begin
      bit from_prev = take[lane_group(lane, r.mode)];
      sum_z[lane] = from_prev ? sum_z_prev[lane] : sum_z_held[lane];
      sum_q[lane] = from_prev ? sum_q_prev[lane] : sum_q_held[lane];
    end
    run_expected = model_og_loop(taken_run, w, count, sum_z, sum_q);
  endtask

  task automatic window_tests(input int windows);
    logic        pending;
    logic        restart;
    logic  [1:0] pending_pass;
    mode_e       pending_mode;
    int restarts = 0, decisions = 0, passes = 0;
    int runs_before = runs_checked;
    pending = 1'b0;
    restart = 1'b1;
    late_phase = 1'b0;
    for (int index = 0; index < windows; index++) begin
      int                length = 120 + $urandom % 80;
      logic              cut = $urandom % 8 == 0;
      logic              run_next = 1'b0;
      int                z_style = $urandom % 4;
      int                k_pick = $urandom % 6;
      int                elig_style = $urandom % 8;
      logic [GROUPS-1:0] allowed;
      beta_k = k_pick == 0 ? 16 : k_pick == 1 ? 17 : k_pick == 2 ? 20 : k_pick == 3 ? 4 :
          4 + $urandom % 17;
      allowed = elig_style == 1 ? 2'b10 : elig_style == 2 ? 2'b01 : elig_style == 3 ? 2'b00 : 2'b11;
      if ($urandom % 8 == 0) late_phase = !late_phase;
      if (restart) begin
        restarts++;
        if ($urandom % 2 == 1) mode = mode_e'(~mode);
      end
      for (int slot = 0; slot < length; slot++) begin
        qual_decision_t d;
        d = '0;
        if (pending && slot == 0) begin
          d.decide = 1'b1;
          d.pass   = pending_pass;
          pending  = 1'b0;
          decisions++;
          passes += int'(pending_pass != '0);
          // A switch on the slot after the window leaves no run, because the mode moved on.
          run_next = $urandom % 4 != 0 && pending_mode == mode;
          decision_mode = pending_mode;
        end
        tap_cycle(slot == 0, restart && slot == 0, (restart && slot == 0) ? 2'b00 : allowed,
                  z_style, d, run_next && slot == 1);
        if (slot == 1 && run_next) begin
          logic [GROUPS-1:0] present = decision_mode == MODE_DUAL ? 2'b11 : 2'b01;
          empty_groups += int'((held_taken() & present) != present);
        end
        if (elig_style == 4) allowed = 2'($urandom % 50 == 0 ? 3 : 0);
        if (cut && slot == length - 10) break;
      end
      restart = cut || $urandom % 6 == 0;
      if (!cut) begin
        pending      = 1'b1;
        pending_mode = mode;
        pending_pass = {mode == MODE_DUAL && $urandom % 3 != 0, $urandom % 3 != 0};
      end
    end
    $display("estimator windows: %0d, restarts %0d, decisions %0d with a pass %0d, loop runs %0d",
             windows, restarts, decisions, passes, runs_checked - runs_before);
    $display("runs after a window with a group that took no slot: %0d", empty_groups);
    $display("late group runs: %0d, on the previous window %0d, without a waiting window %0d",
             late_runs, late_taken, late_dropped);
    $display("late group runs that drop a window because of the window before it: %0d",
             late_dropped_before);
    check(empty_groups > 0, "windows must reach a group without eligible slots");
    check(late_taken > 0 && late_dropped > 0, "late runs must both take and drop a window");
    check(late_dropped_before > 0, "late runs must drop a window for the window before it");
  endtask

  // FAILING INPUT AT LATE LOOP GAINS
  // Group 0 fails windows 3 and 4, group 1 passes every window, and a restart comes on the first
  // slot of windows 0 and 9. Window 5 holds the end of the failing input and must not be taken,
  // nor may the windows on either side of a restart. Windows 6 and 7 must be taken.
  task automatic failing_input_case();
    localparam int WINDOWS = 13;
    bit pass[WINDOWS] = '{1, 1, 1, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1};  // group 0
    bit restart[WINDOWS] = '{1, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0};
    // whether the run on each window takes the window before it, for groups 0 and 1
    bit take_first[WINDOWS] = '{0, 0, 1, 0, 0, 0, 0, 1, 1, 0, 0, 1, 0};
    bit take_second[WINDOWS] = '{0, 0, 1, 1, 1, 1, 1, 1, 1, 0, 0, 1, 0};
    int errors_before = errors;
    string wrong = "";  // runs with a wrong write-back
    bit late_before = late_phase;
    late_phase   = 1'b1;
    groups_fixed = 1'b1;
    beta_k       = 4 + $urandom % 17;
    for (int index = 0; index < WINDOWS; index++) begin
      if (restart[index]) mode = MODE_DUAL;
      for (int slot = 0; slot < 160; slot++) begin
        qual_decision_t d;
        d = '0;
        if (index > 0 && slot == 0) begin
          d.decide = 1'b1;
          d.pass = {1'b1, pass[index-1]};
          decision_mode = mode;
          fixed_groups = d.pass;
        end
        tap_cycle(slot == 0, restart[index] && slot == 0, restart[index] && slot == 0 ? '0 : '1, 1,
                  d, index > 0 && slot == 1);
        if (index > 0 && slot == 1) begin
          check(held_taken() == '1, "both groups take slots in every window");
        end
        for (int g = 0; g < GROUPS && index > 0 && slot == RESULT_CYCLE + 1; g++) begin
          logic take = g == 0 ? take_first[index-1] : take_second[index-1];
          logic right = result.valid[g*LANES/2+:LANES/2] == {(LANES / 2) {take}};
          check(right, $sformatf("group %0d write-back at the run on window %0d", g, index - 1));
          if (!right) wrong = {wrong, $sformatf(" %0d/%0d", index - 1, g)};
        end
      end
    end
    late_phase   = late_before;
    groups_fixed = 1'b0;
    $display("failing input at late loop gains: %0d errors, wrong write-backs (window/group):%s",
             errors - errors_before, wrong == "" ? " none" : wrong);
  endtask

  // RESET IN FLIGHT
  task automatic reset_in_flight();
    qual_decision_t d;
    d = '0;
    for (int slot = 0; slot < 40; slot++) tap_cycle(slot == 0, 1'b0, 2'b11, 0, d, 1'b0);
    decision_mode = mode;
    d.decide = 1'b1;
    d.pass = 2'b11;
    tap_cycle(1'b1, 1'b0, 2'b11, 0, d, 1'b0);
    tap_cycle(1'b0, 1'b0, 2'b11, 0, '0, 1'b1);
    repeat (10) tap_cycle(1'b0, 1'b0, 2'b11, 0, '0, 1'b0);
    rst_n = 1'b0;
    @(negedge clk);
    check(snapshot === '0 && result === '0 && taken_groups === '0,
          "snapshot, sums and result at reset values during reset");
    rst_n = 1'b1;
    model_reset();
    sums_reset();
    taken = '0;
    run_cycle = -1000;
    run_expected = '0;
    decision_mode = MODE_SINGLE;
    repeat (RESULT_CYCLE) tap_cycle(1'b0, 1'b0, 2'b00, 0, '0, 1'b0);
    check(result === '0, "no result after a reset in flight");
    $display("reset in flight done");
  endtask

  initial begin
    int seed, windows, loops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("windows=%d", windows)) windows = 400;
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
    loop_sums = '0;
    mode = MODE_SINGLE;
    decision_mode = MODE_SINGLE;
    cycle_count = 0;
    run_expected = '0;
    model_reset();
    sums_reset();
    taken = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    loop_tests(loops);
    window_tests(windows);
    failing_input_case();
    reset_in_flight();
    $display("tic_offgain_tb LANES=%0d: %0d checks, %0d loop runs, %0d errors", LANES, checks_run,
             runs_checked, errors);
    if (errors != 0) $fatal(1, "tic_offgain_tb FAILED");
    $display("tic_offgain_tb PASSED");
    $finish;
  end

endmodule
