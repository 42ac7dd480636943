// TRACKING, STEP LEARNING AND THE NOISE TERM

// Relative errors below are the sampling error that the front end leaves on a channel after its
// landed code and its fine skew d, less that of the group's reference channel, in Ts.
class tic_track_test extends tic_target_test;
  localparam int StateAcquire = 1;
  localparam int StateTrack = 2;
  localparam int ThresholdReset = 3146;
  localparam int ThresholdTop = 31457;
  localparam int StepHighest = 65535;

  int learn_period;
  int learn_shift;
  int threshold;
  int window;

  function new(string test_name, virtual tic_tb_if vif, longint unsigned seed);
    super.new(test_name, vif, seed);
    learn_period = 16;
    learn_shift = 2;
    threshold = ThresholdReset;
  endfunction

  // +LEARN_PERIOD, +LEARN_SHIFT and +THRESHOLD beside the settings of the base class
  function void read_track_overrides();
    read_overrides();
    void'($value$plusargs("LEARN_PERIOD=%d", learn_period));
    void'($value$plusargs("LEARN_SHIFT=%d", learn_shift));
    void'($value$plusargs("THRESHOLD=%d", threshold));
    window = 1 << est_window;
  endfunction

  function int lane_of(int g, int c);
    return int'(map[g*channels+c]);
  endfunction

  function int reference();
    return est_ref % channels;
  endfunction

  // Loop gain of the lag-1 tracker with ring solve on a tone, the same in every spatial mode:
  // the MSD slope over the MSD, 2 pi f cot(pi f)
  function real tone_gain(real freq);
    real angle = 3.141592653589793 * freq;
    return 2.0 * angle * $cos(angle) / $sin(angle);
  endfunction

  // Fraction of a sampling error step that the tracker has closed by the read point of its
  // updates-th update after the step, for a loop gain per update. The committed MSD follows the
  // error through the recursion, a pole of (1 - 2^-BETA_K)^W per window. It starts from the whole
  // error when the recursion has already settled on it (settled = 1.0), and from none of it when the
  // error appears at a tracking landing, which keeps C.
  function real closed_fraction(real gain, int updates, real settled);
    real pole = (1.0 - 1.0 / real'(1 << beta_k)) ** real'(window);
    real estimate = settled;
    real moved = 0.0;
    for (int i = 1; i < updates; i++) begin
      moved += gain * estimate;
      estimate = pole * estimate + (1.0 - pole) * (1.0 - moved);
    end
    return moved;
  endfunction

  // Time constant of the MSD recursion in windows
  function real recursion_windows();
    real pole = (1.0 - 1.0 / real'(1 << beta_k)) ** real'(window);
    return pole / (1.0 - pole);
  endfunction

  function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task wait_state(int state, longint limit, output bit reached);
    bit [31:0] data;
    reached = 0;
    for (longint waited = 0; waited <= limit; waited += 1024) begin
      rd(AddrEstStatus, data);
      reached = data[1:0] == 2'(state) && (groups == 1 || data[3:2] == 2'(state));
      if (reached) return;
      wait_slots(1024);
    end
  endtask

  task read_group(int g, output int code[$], output int skew[$], output int step[$]);
    bit [31:0] data;
    code.delete();
    skew.delete();
    step.delete();
    for (int c = 0; c < channels; c++) begin
      int l = g * channels + c;
      rd(BASE_TRIM_CODE + 4 * l, data);
      code.push_back(int'(data));
      rd(BASE_SKEW + 4 * l, data);
      skew.push_back(int'($signed(data)));
      rd(BASE_TRIM_STEP + 4 * l, data);
      step.push_back(int'(data));
    end
  endtask

  task relative_errors(int g, output real error[$], output int skew[$]);
    int code[$];
    int step[$];
    int r = reference();
    read_group(g, code, skew, step);
    error.delete();
    for (int c = 0; c < channels; c++) begin
      real own = env.fe.effective_skew(lane_of(g, c)) - real'(skew[c]) / Ts;
      real base = env.fe.effective_skew(lane_of(g, r)) - real'(skew[r]) / Ts;
      error.push_back(own - base);
    end
  endtask

  // Largest swing of d(m) - d(ref) over a number of reads one window apart, in 2^-20 Ts
  task quiet_swing(int reads, output int swing[GROUPS]);
    int low [LANES];
    int high[LANES];
    for (int i = 0; i < reads; i++) begin
      for (int g = 0; g < groups; g++) begin
        int code[$];
        int skew[$];
        int step[$];
        read_group(g, code, skew, step);
        for (int c = 0; c < channels; c++) begin
          int l = g * channels + c;
          int v = skew[c] - skew[reference()];
          if (i == 0 || v < low[l]) low[l] = v;
          if (i == 0 || v > high[l]) high[l] = v;
        end
      end
      wait_slots(window);
    end
    for (int g = 0; g < groups; g++) begin
      swing[g] = 0;
      for (int c = 0; c < channels; c++) begin
        int l = g * channels + c;
        if (high[l] - low[l] > swing[g]) swing[g] = high[l] - low[l];
      end
    end
  endtask
endclass

// 1. LEARNED STEP AGAINST THE TRUE STEP
// Every trim step is 10% to 20% off. Tracking settles with TRIM_THRESHOLD at its top, so that no
// tracking event happens by itself. Each round then moves the front end's skews so that the
// tracker carries every channel but the reference to d = +Jump or -Jump (alternating, the
// reference taking what the leakage leaves), waits four learning periods for their trend to die
// down, and lowers the threshold for one tracking event. The landing leaves each moved channel's
// step error as a sampling error, which the tracker closes and the learner takes up.
//
// BETA_K 11, TRACK_GAIN 4/6 and LEARN_PERIOD 64 replace the reset values. At BETA_K 8 the tone's
// ripple in the recursive MSD swings d by more than the learner's trend bound of step / 8, and at
// TRACK_FLOOR 12 the tracker closes under 1% of a step error within 16 updates, so the learner
// would see mostly noise.
class tic_test_track_learn extends tic_track_test;
  localparam real Jump = 0.004;  // Ts, 0.001 Ts beyond the reset threshold
  localparam real GainMargin = 0.8;  // on the tone's loop gain, for the estimator's own error
  int rounds;
  real freq[GROUPS];

  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name, bit dual_mode);
    super.new(test_name, vif, seed);
    dual = dual_mode;
    beta_k = 11;
    track_init = 4;
    track_floor = 6;
    learn_period = 64;
    rounds = 3;
    read_track_overrides();
    void'($value$plusargs("ROUNDS=%d", rounds));
    watchdog_cycles = 4 * longint'(Frames) +
        (longint'(rounds) + 1) * longint'(5 * learn_period + 48) * longint'(window);
  endfunction

  function int sign_of_channel(int c);
    int index = (c - reference() + channels) % channels - 1;
    if (c == reference()) return 0;
    return (index % 2 == 0) ? 1 : -1;
  endfunction

  // With the group mean of d held at zero, d(ref) settles at -Jump times the sum of the signs,
  // so channel m needs d(m) - d(ref) = (sign + sum) Jump.
  task move_skews(int round, int g);
    int code[$];
    int skew[$];
    int step[$];
    int total = 0;
    read_group(g, code, skew, step);
    for (int c = 0; c < channels; c++) total += sign_of_channel(c);
    for (int c = 0; c < channels; c++) begin
      real target = real'(sign_of_channel(c) + total) * Jump;
      real jump = target - real'(skew[c] - skew[reference()]) / Ts;
      if (c == reference()) continue;
      env.fe.skew[lane_of(g, c)] += jump;
      note($sformatf(
           "round %0d group %0d channel %0d: d %0d, skew moved by %0.5f Ts",
           round,
           g,
           c,
           skew[c],
           jump
           ));
    end
  endtask

  virtual task body();
    int learned[LANES];
    int moved[LANES];
    int motion[LANES];  // largest change of d(m) - d(ref) over the period before an event
    int swing[GROUPS];
    real gain_low;
    real fraction;
    real contraction;
    bit reached;
    bit [31:0] data;
    // settling time of the MSD recursion
    int pause = (1 << (beta_k + 2)) + 2 * window;

    impairments(tic_frontend::noise_for_snr(ToneAmplitude, 60.0));
    for (int p = 0; p < LANES; p++) begin
      real size = rng.uniform_range(0.1, 0.2);
      env.fe.step_error[p] = rng.chance(0.5) ? size : -size;
    end
    freq[0] = odd_bin(0.09);
    freq[1] = odd_bin(0.07);
    for (int g = 0; g < GROUPS; g++) begin
      env.fe.set_silence(g);
      env.fe.add_tone(g, ToneAmplitude, freq[g], rng.uniform_range(0.0, 6.28));
    end
    print_mismatch();
    hw_reset();
    enter_mode(dual);
    check_step_assumption();
    wr(AddrTrimThreshold, ThresholdTop);
    wr(AddrLearnPeriod, 32'(learn_period));
    wr(AddrLearnShift, 32'(learn_shift));
    configure_cal(1);
    note($sformatf(
         "learning: LEARN_PERIOD %0d, LEARN_SHIFT %0d, event threshold %0d, %0d rounds",
         learn_period,
         learn_shift,
         threshold,
         rounds
         ));
    wait_state(StateTrack, 4 * Frames, reached);
    check(reached, "every group in TRACK");
    if (!reached) return;
    wait_slots(3 * learn_period * window);
    quiet_swing(8, swing);
    for (int g = 0; g < groups; g++) begin
      note($sformatf(
           "group %0d: d(m) - d(ref) swings by at most %0d over 8 quiet windows", g, swing[g]));
      check(swing[g] < int'(STEP_RESET) / 8, $sformatf(
            "group %0d: quiet swing %0d below the learner's trend bound", g, swing[g]));
    end
    for (int l = 0; l < LANES; l++) begin
      learned[l] = 0;
      moved[l]   = 0;
      motion[l]  = 0;
    end

    for (int round = 0; round < rounds; round++) begin
      int before_code[GROUPS][$];
      int before_step[GROUPS][$];
      int middle[GROUPS][$];
      int strobes;
      bit strobed;
      for (int g = 0; g < groups; g++) move_skews(round, g);
      wait_slots(3 * learn_period * window);
      for (int g = 0; g < groups; g++) begin
        int code[$];
        int step[$];
        read_group(g, code, middle[g], step);
      end
      wait_slots(learn_period * window);

      for (int g = 0; g < groups; g++) begin
        int skew[$];
        read_group(g, before_code[g], skew, before_step[g]);
        for (int c = 0; c < channels; c++) begin
          int l = g * channels + c;
          int sign = sign_of_channel(c);
          int drift = (skew[c] - skew[reference()]) - (middle[g][c] - middle[g][reference()]);
          if (drift < 0) drift = -drift;
          if (drift > motion[l]) motion[l] = drift;
          if (sign == 0) continue;
          check(sign * skew[c] > threshold, $sformatf(
                "round %0d group %0d channel %0d: d %0d beyond the threshold before the event",
                round,
                g,
                c,
                skew[c]
                ));
        end
      end

      strobes = flags.strobe_edges.size();
      wr(AddrTrimThreshold, 32'(threshold));
      strobed = 0;
      for (int i = 0; i < 4 * window / 16 && !strobed; i++) begin
        wait_slots(16);
        strobed = flags.strobe_edges.size() > strobes;
      end
      check(strobed, $sformatf("round %0d: tracking event strobed", round));
      wr(AddrTrimThreshold, ThresholdTop);
      wait_slots(pause + (learn_period + 4) * window);

      for (int g = 0; g < groups; g++) begin
        int code[$];
        int skew[$];
        int step[$];
        read_group(g, code, skew, step);
        for (int c = 0; c < channels; c++) begin
          int l = g * channels + c;
          if (sign_of_channel(c) != 0) begin
            moved[l]++;
            check(code[c] - before_code[g][c] == sign_of_channel(c), $sformatf(
                  "round %0d group %0d channel %0d: code %0d to %0d, one code toward d",
                  round,
                  g,
                  c,
                  before_code[g][c],
                  code[c]
                  ));
          end
          if (step[c] != before_step[g][c]) learned[l]++;
          note($sformatf(
               "round %0d group %0d channel %0d: code %0d, d %0d, step %0d to %0d, true step %0.1f",
               round,
               g,
               c,
               code[c],
               skew[c],
               before_step[g][c],
               step[c],
               env.fe.step_true(
                   lane_of(g, c)
               ) * Ts
               ));
        end
      end
    end

    // A learning event sees the fraction of the step error that the tracker closes in
    // LEARN_PERIOD updates and takes 2^-LEARN_SHIFT of it, so each event keeps at most
    // 1 - fraction / 2^LEARN_SHIFT of the step error. The observation is the difference of two
    // reads of d(m) - d(ref) less a trend, which is itself a difference of two reads, so it carries
    // about twice the swing of quiet reads, and a trend left from the skew move can be off by
    // twice the motion seen over the period before the event. These errors add up over the events
    // but are contracted with them, hence at most min(events, 1 / (1 - kept)) tolerances.
    for (int g = 0; g < groups; g++) begin
      int code[$];
      int skew[$];
      int step[$];
      gain_low = GainMargin * tone_gain(freq[g]) / real'(1 << track_floor);
      fraction = closed_fraction(gain_low, learn_period, 0.0);
      contraction = 1.0 - fraction / real'(1 << learn_shift);
      note($sformatf(
           "group %0d: tone %0.4f fs, loop gain per update at least %0.4f, fraction closed %0.3f, error kept per learning event at most %0.3f",
           g,
           freq[g],
           gain_low,
           fraction,
           contraction
           ));
      read_group(g, code, skew, step);
      for (int c = 0; c < channels; c++) begin
        int  l = g * channels + c;
        real truth = env.fe.step_true(lane_of(g, c)) * Ts;
        real start = magnitude(real'(STEP_RESET) - truth);
        real now = magnitude(real'(step[c]) - truth);
        real noise_events = real'(learned[l]);
        real tolerance = 2.0 * real'(swing[g] + motion[l]) / real'(1 << learn_shift) + 1.0;
        real bound;
        if (noise_events > 1.0 / (1.0 - contraction)) noise_events = 1.0 / (1.0 - contraction);
        bound = start * (contraction ** real'(learned[l])) + noise_events * tolerance;

        // A true step below the lowest learned step can only be approached down to that step
        if (bound < real'(LEARN_STEP_MIN) - truth) bound = real'(LEARN_STEP_MIN) - truth;
        check(step[c] >= LEARN_STEP_MIN && step[c] <= StepHighest, $sformatf(
              "group %0d channel %0d: step %0d within %0d to %0d",
              g,
              c,
              step[c],
              LEARN_STEP_MIN,
              StepHighest
              ));
        note($sformatf(
             "SUMMARY learn %0d %s seed %0d group %0d channel %0d true %0.1f learned %0d nominal error %0.1f learned error %0.1f bound %0.1f tolerance %0.1f events %0d learned %0d",
             LANES,
             mode_name(),
             seed,
             g,
             c,
             truth,
             step[c],
             start,
             now,
             bound,
             tolerance,
             moved[l],
             learned[l]
             ));
        if (c == reference()) begin
          check(step[c] == int'(STEP_RESET), $sformatf(
                "group %0d: reference step unchanged (%0d)", g, step[c]));
          continue;
        end
        check(learned[l] >= 1, $sformatf(
              "group %0d channel %0d learned in %0d of %0d events", g, c, learned[l], moved[l]));
        check(now <= bound && now < start, $sformatf(
              "group %0d channel %0d: |learned - true| %0.1f within %0.1f and below |nominal - true| %0.1f",
              g,
              c,
              now,
              bound,
              start
              ));
      end
    end
    rd(ADDR_ERR, data);
    note($sformatf("ERR %02h at the end", data[5:0]));
  endtask
endclass

// 2. DRIFT AND A LONG FREEZE
// After convergence two channels of every group ramp in opposite directions by Ramp over
// RampSlots. Each relative error is a loop with gain G / 2^s per update (G the tone's loop gain,
// s = TRACK_FLOOR) that sees the error through the MSD recursion, whose time constant is tau
// windows. A ramp of r per window therefore leaves a lag of r (2^s / G + tau), plus about two
// windows of decision and write-back delay. The ramp is chosen against the sign of d, so that d
// stays inside the threshold and no landing adds its step error. BETA_K is 11 because at 8 the
// offset loop follows the tone's ripple and its spurs miss the target whatever the skews do.
// A freeze of FreezeSlots follows while the two channels drift back by half the ramp. Nothing may
// move, and after release the error must close at the floor gain, not at the TRACK_INIT gain of a
// restarted schedule.
class tic_test_track_drift extends tic_track_test;
  localparam real Ramp = 0.002;  // Ts
  localparam int RampSlots = 1 << 16;
  localparam int FreezeSlots = 1 << 15;
  localparam real LagMargin = 1.25;
  localparam real GainMargin = 0.8;
  localparam int ReleaseUpdates = 16;
  real freq[GROUPS];

  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name, bit dual_mode);
    super.new(test_name, vif, seed);
    dual = dual_mode;
    beta_k = 11;
    track_init = 4;
    track_floor = 6;
    read_track_overrides();
    watchdog_cycles = 4 * longint'(Frames) + longint'(RampSlots) + 2 * longint'(FreezeSlots) +
        200000;
  endfunction

  // Every coefficient, code and step of the running mode
  task read_all(output int values[$]);
    bit [31:0] data;
    values.delete();
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_OFFSET + 4 * l, data);
      values.push_back(int'(data));
      rd(BASE_GAIN + 4 * l, data);
      values.push_back(int'(data));
      rd(BASE_SKEW + 4 * l, data);
      values.push_back(int'(data));
      rd(BASE_ESQ + 4 * l, data);
      values.push_back(int'(data));
      rd(BASE_TRIM_CODE + 4 * l, data);
      values.push_back(int'(data));
      rd(BASE_TRIM_STEP + 4 * l, data);
      values.push_back(int'(data));
    end
    rd(AddrEstStatus, data);
    values.push_back(int'(data[15:0]));
  endtask

  virtual task body();
    int up[GROUPS];
    int down[GROUPS];
    real rate[LANES];
    real base[GROUPS][$];
    real worst[GROUPS];
    real lag[GROUPS];
    real spur;
    bit ok;
    bit reached;
    int swing[GROUPS];
    int saved[$];
    int strobes;
    int count_before[GROUPS];
    longint start;
    longint release_slot;
    real at_release[GROUPS][$];
    trim_code_t [LANES-1:0] pins;

    impairments(tic_frontend::noise_for_snr(ToneAmplitude, 60.0));
    freq[0] = odd_bin(0.09);
    freq[1] = odd_bin(0.07);
    for (int g = 0; g < GROUPS; g++) begin
      env.fe.set_silence(g);
      env.fe.add_tone(g, ToneAmplitude, freq[g], rng.uniform_range(0.0, 6.28));
    end
    print_mismatch();
    hw_reset();
    enter_mode(dual);
    check_step_assumption();
    configure_cal(1);
    wait_state(StateTrack, 4 * Frames, reached);
    check(reached, "every group in TRACK");
    if (!reached) return;
    wait_slots(1 << 15);
    quiet_swing(8, swing);

    // RAMP
    for (int p = 0; p < LANES; p++) rate[p] = 0.0;
    for (int g = 0; g < groups; g++) begin
      real error[$];
      int  skew [$];
      relative_errors(g, error, skew);
      base[g] = error;
      up[g]   = -1;
      down[g] = -1;
      for (int c = 0; c < channels; c++) begin
        if (c == reference()) continue;
        if (up[g] < 0 || skew[c] < skew[up[g]]) up[g] = c;
        if (down[g] < 0 || skew[c] > skew[down[g]]) down[g] = c;
      end
      rate[lane_of(g, up[g])] = Ramp / real'(RampSlots);
      rate[lane_of(g, down[g])] = -Ramp / real'(RampSlots);
      lag[g] = LagMargin * Ramp * real'(window) / real'(RampSlots) *
          (real'(1 << track_floor) / tone_gain(freq[g]) + recursion_windows() + 2.0) +
          real'(swing[g]) / Ts;
      worst[g] = 0.0;
      note($sformatf(
           "group %0d: channel %0d (d %0d) ramps up and channel %0d (d %0d) down by %0.4f Ts over %0d slots, lag bound %0.6f Ts (quiet swing %0d)",
           g,
           up[g],
           skew[up[g]],
           down[g],
           skew[down[g]],
           Ramp,
           RampSlots,
           lag[g],
           swing[g]
           ));
    end
    strobes = flags.strobe_edges.size();
    start   = slot_now();
    env.fe.set_drift(rate, slot_edge(start + 1), slot_edge(start + longint'(RampSlots)));
    for (
        longint mark = 8 * window;
        mark <= longint'(RampSlots) + 16 * longint'(window);
        mark += 8 * window
    ) begin
      wait_slot(start + mark);
      for (int g = 0; g < groups; g++) begin
        real error[$];
        int  skew [$];
        relative_errors(g, error, skew);
        for (int c = 0; c < channels; c++) begin
          if (magnitude(error[c] - base[g][c]) > worst[g])
            worst[g] = magnitude(error[c] - base[g][c]);
        end
      end
    end
    for (int g = 0; g < groups; g++) begin
      check(lag[g] < 0.5 * Ramp, $sformatf(
            "group %0d: at TRACK_FLOOR %0d the lag bound %0.6f Ts is below half the ramp",
            g,
            track_floor,
            lag[g]
            ));
      check(worst[g] <= lag[g], $sformatf(
            "group %0d: relative error moved by at most %0.6f Ts under the ramp, bound %0.6f Ts",
            g,
            worst[g],
            lag[g]
            ));
      note($sformatf(
           "SUMMARY drift %0d %s seed %0d group %0d floor %0d worst %0.6f bound %0.6f",
           LANES,
           mode_name(),
           seed,
           g,
           track_floor,
           worst[g],
           lag[g]
           ));
    end
    note($sformatf("%0d trim strobes during the ramp", flags.strobe_edges.size() - strobes));
    wait_slots(1 << 15);
    measure_spurs("after_ramp", 8192, spur, ok);
    check(ok && spur <= SpurLimit, $sformatf(
          "spurs at or below %0.0f dBc after the ramp (worst %0.2f dBc)", SpurLimit, spur));

    // LONG FREEZE
    freeze_wait(1);
    read_all(saved);
    pins = vif.trim_code;
    strobes = flags.strobe_edges.size();
    model_sync();
    for (int g = 0; g < groups; g++) begin
      count_before[g] = sb.model.seq[sb.model.mode][g].track_count;
    end
    for (int p = 0; p < LANES; p++)
      rate[p] = -0.5 * rate[p] * real'(RampSlots) / real'(FreezeSlots);
    start = slot_now();
    env.fe.set_drift(rate, slot_edge(start + 1), slot_edge(start + longint'(FreezeSlots)));
    for (int i = 1; i <= 8; i++) begin
      int now[$];
      int differ = 0;
      wait_slot(start + longint'(i) * FreezeSlots / 8);
      read_all(now);
      foreach (now[k]) if (now[k] != saved[k]) differ++;
      check(differ == 0, $sformatf(
            "frozen for %0d slots: %0d coefficient, code, step or status words moved",
            i * FreezeSlots / 8,
            differ
            ));
      check(vif.trim_code == pins, $sformatf(
            "frozen for %0d slots: trim_code_o unchanged", i * FreezeSlots / 8));
    end
    check(flags.strobe_edges.size() == strobes, $sformatf(
          "no trim strobe while frozen (%0d)", flags.strobe_edges.size() - strobes));
    model_sync();
    for (int g = 0; g < groups; g++) begin
      int count_after = sb.model.seq[sb.model.mode][g].track_count;
      check(count_after == count_before[g], $sformatf(
            "group %0d: the model's tracker count held through the freeze (%0d, %0d)",
            g,
            count_before[g],
            count_after
            ));
    end

    // RELEASE
    for (int g = 0; g < groups; g++) begin
      int skew[$];
      relative_errors(g, at_release[g], skew);
    end
    freeze(0);
    release_slot = last_apb_slot();
    wait_slot(release_slot + longint'(ReleaseUpdates * window) + 64);
    // The estimators ran through the freeze, so the recursion has settled on the open error and
    // the scalar loop of closed_fraction applies. Between 13 and 17 updates fall in the wait.
    for (int g = 0; g < groups; g++) begin
      real error[$];
      int skew[$];
      real gain_floor = tone_gain(freq[g]) / real'(1 << track_floor);
      real gain_init = tone_gain(freq[g]) / real'(1 << track_init);
      real low = 1.0 - closed_fraction(gain_floor, ReleaseUpdates + 2, 1.0) - 0.05;
      real high = 1.0 - closed_fraction(GainMargin * gain_floor, ReleaseUpdates - 2, 1.0) + 0.05;
      relative_errors(g, error, skew);
      for (int i = 0; i < 2; i++) begin
        int  c = (i == 0) ? up[g] : down[g];
        real opened = at_release[g][c] - base[g][c];
        real left = error[c] - base[g][c];
        real ratio = left / opened;
        note($sformatf(
             "group %0d channel %0d: %0.6f Ts open at release, %0.6f Ts after %0d windows, ratio %0.3f (floor gain gives %0.3f to %0.3f, a restart at TRACK_INIT %0.3f)",
             g,
             c,
             opened,
             left,
             ReleaseUpdates,
             ratio,
             low,
             high,
             1.0 - closed_fraction(
                 gain_init, ReleaseUpdates + 1, 1.0
             )
             ));
        check(magnitude(opened) > 4.0 * real'(swing[g]) / Ts, $sformatf(
              "group %0d channel %0d: error opened during the freeze (%0.6f Ts)", g, c, opened));
        check(ratio >= low && ratio <= high, $sformatf(
              "group %0d channel %0d: error kept after %0d windows %0.3f, floor gain gives %0.3f to %0.3f",
              g,
              c,
              ReleaseUpdates,
              ratio,
              low,
              high
              ));
      end
    end

    // Settled again without overshoot
    wait_slot(release_slot + longint'(FreezeSlots));
    for (int g = 0; g < groups; g++) begin
      real error[$];
      int skew[$];
      real moved = 0.0;
      relative_errors(g, error, skew);
      for (int c = 0; c < channels; c++) begin
        if (magnitude(error[c] - base[g][c]) > moved) moved = magnitude(error[c] - base[g][c]);
      end
      check(moved <= lag[g], $sformatf(
            "group %0d: %0d slots after release every relative error within %0.6f Ts of its value before the ramp (%0.6f)",
            g,
            FreezeSlots,
            lag[g],
            moved
            ));
    end
    measure_spurs("after_freeze", 8192, spur, ok);
    check(ok && spur <= SpurLimit, $sformatf(
          "spurs at or below %0.0f dBc after the freeze (worst %0.2f dBc)", SpurLimit, spur));
    for (int g = 0; g < groups; g++) print_channels(g);
  endtask
endclass

// 3. ACQUISITION WITH THE NOISE TERM
// A tone with heavy converter noise, EST_SIGMA2 set to the noise power at the output. Each pass is
// caught at its event's strobe, while the committed state is still the one the solver used, so
// that the snapshot gives the solver's input. ACQ_EST must equal the fixed-point solver on those
// MSDs with the same noise term. The same MSDs solved without the noise term give the estimate of
// EST_SIGMA2 = 0 on the same data.
//
// With a tone, C(m) = A^2 (1 - cos(2 pi f (1 + skew difference))) + 2 sigma^2 at the output. The
// square root compresses the skew term by C0 / (C0 + 2 sigma^2), and eq. (9) already returns a
// little less than the skew at this frequency, so leaving the noise term out shrinks every
// estimate of the first pass by a further 20% or so. Subtracting it must bring the estimate closer
// to the true skew whenever that shrinkage is large against the estimator's own error, which the
// noise level below makes sure of. In recursive mode the pass needs 2^BLOCK_LOG2 eligible slots
// after the clear, and C must have settled by then for the scaled noise term to fit it, so those
// runs set BETA_K at least two below BLOCK_LOG2.
class tic_test_acq_sigma2 extends tic_track_test;
  localparam real NoiseRms = 200.0;  // LSB at the converter
  localparam real Amplitude = 1200.0;
  int strobes_seen;
  bit status_timing;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("acq_sigma2", vif, seed);
    // Loop gains of the runs the improvement check was sized on
    offset_shift = 1;
    gain_shift = 2;
    acq_passes = 2;
    block_log2 = 16;
    sigma2 = -1;
    status_timing = 0;
    read_track_overrides();
    void'($value$plusargs("STATUS_TIMING=%d", status_timing));
    watchdog_cycles = (longint'(acq_passes) + 2) * (longint'(1) << block_log2) * 2 + 100000;
  endfunction

  task read_snap_c1(int l, output longint value);
    bit [31:0] word[3];
    for (int w = 0; w < 3; w++) rd(BaseSnap + 16 * l + 4 * w, word[w]);
    value = longint'({word[2][15:0], word[1][15:0], word[0][15:0]});
  endtask

  // Wait for the strobe of the next acquisition event, watching the pins only. Strobes already
  // counted in strobes_seen (the reset strobe and earlier passes) are skipped. The strobe comes
  // TRIM_PREP slots after the acceptance, and the landing 1 + S slots after it, so the committed
  // state is still the solver's and the front end still has the old codes.
  task wait_pass_strobe(longint limit, output bit seen);
    longint deadline = slot_now() + limit;
    seen = 0;
    while (slot_now() < deadline && !seen) begin
      wait_slots(1);
      seen = flags.strobe_edges.size() > strobes_seen;
    end
    strobes_seen = flags.strobe_edges.size();
  endtask

  // With +STATUS_TIMING=1, STATUS is read around the acceptance edge k of the next event, which
  // falls W slots after that of the previous pass or a multiple of W later. A read that completes
  // at k + 1 shows the decisions of slots up to k - 1, so TRIM_BUSY must still be 0, and the next
  // read that can be placed, at k + 7, must show the event busy.
  task wait_pass_status(longint accept, longint limit, output bit seen);
    bit [31:0] early;
    bit [31:0] late;
    longint deadline = slot_now() + limit;
    seen = 0;
    while (accept < slot_now() + 8) accept += longint'(window);
    while (accept < deadline && !seen) begin
      rd_at(ADDR_STATUS, slot_edge(accept + 1), early);
      rd_at(ADDR_STATUS, slot_edge(accept + 7), late);
      if (late[4]) begin
        seen = 1;
        check(!early[4], $sformatf(
              "automatic event accepted at slot %0d: TRIM_BUSY 0 in a read at edge k + 1 (%03h), 1 at k + 7 (%03h)",
              accept,
              early[10:0],
              late[10:0]
              ));
      end
      accept += longint'(window);
    end
  endtask

  virtual task body();
    real freq = odd_bin(0.1);
    int clamps_total = 0;
    longint accept = -1;
    bit [31:0] data;

    env.fe.randomize_mismatch(0.06, 0.02, 16.0, 0.2);
    env.fe.noise_rms = NoiseRms;
    env.fe.set_silence(0);
    env.fe.add_tone(0, Amplitude, freq, rng.uniform_range(0.0, 6.28));
    if (sigma2 < 0) sigma2 = longint'(256.0 * (NoiseRms * NoiseRms + 1.0 / 12.0) + 0.5);
    check(!recursive || beta_k + 2 <= block_log2, $sformatf(
          "recursive pass: BETA_K %0d at least two below BLOCK_LOG2 %0d", beta_k, block_log2));
    print_mismatch();
    hw_reset();
    enter_mode(1'b0);
    configure_cal(1);
    strobes_seen = flags.strobe_edges.size();
    note($sformatf(
         "tone %0.4f fs at %0.0f LSB, converter noise %0.1f LSB rms, EST_SIGMA2 %0d, C1 about %0.0f per sample at the output",
         freq,
         Amplitude,
         NoiseRms,
         sigma2,
         256.0 * Amplitude * Amplitude * (1.0 - $cos(
             6.283185307179586 * freq
         )) + 2.0 * real'(sigma2)
         ));

    for (int pass = 1; pass <= acq_passes; pass++) begin
      longint msd[$];
      longint estimate[$];
      longint plain[$];
      int clamps;
      int clamps_plain;
      bit solved;
      bit seen;
      real error_noise = 0.0;
      real error_plain = 0.0;
      real truth[$];
      int ref_lane = lane_of(0, reference());

      if (status_timing && accept >= 0) begin
        wait_pass_status(accept, 4 * (longint'(1) << block_log2), seen);
      end else wait_pass_strobe(4 * (longint'(1) << block_log2), seen);
      check(seen, $sformatf("pass %0d: acquisition event seen", pass));
      if (!seen) return;

      // The pass measured the skews left by the codes before its own landing, which the front end
      // takes about four slots after the strobe
      for (int c = 0; c < channels; c++) begin
        truth.push_back(env.fe.effective_skew(lane_of(0, c)) - env.fe.effective_skew(ref_lane));
      end
      wr(AddrSnapshot, 1);
      for (int c = 0; c < channels; c++) begin
        longint value;
        read_snap_c1(c, value);
        msd.push_back(value);
      end
      solved = cal_solve(msd, reference(), sigma2, block_log2, recursive, estimate, clamps);
      void'(cal_solve(msd, reference(), 0, block_log2, recursive, plain, clamps_plain));
      check(solved, $sformatf("pass %0d: solver has a result", pass));
      if (!solved) return;
      clamps_total += clamps;

      for (int c = 0; c < channels; c++) begin
        real with_noise = real'(estimate[c]) / Ts;
        real without = real'(plain[c]) / Ts;
        rd(BaseAcqEst + 4 * c, data);
        check(longint'(int'($signed(data))) == estimate[c], $sformatf(
              "pass %0d: ACQ_EST[%0d] = %0d, the solver on the snapshot MSDs gives %0d",
              pass,
              c,
              int'($signed(
                  data
              )),
              estimate[c]
              ));
        note($sformatf(
             "pass %0d channel %0d: C1 %0d, true %0.5f, estimate %0.5f with EST_SIGMA2, %0.5f without",
             pass,
             c,
             msd[c],
             truth[c],
             with_noise,
             without
             ));
        if (c == reference()) continue;
        error_noise += (with_noise - truth[c]) ** 2;
        error_plain += (without - truth[c]) ** 2;
      end
      error_noise = $sqrt(error_noise / real'(channels - 1));
      error_plain = $sqrt(error_plain / real'(channels - 1));
      note($sformatf(
           "SUMMARY sigma2 %0d recursive %0d seed %0d pass %0d rms error %0.5f Ts with EST_SIGMA2 %0d, %0.5f Ts with 0",
           LANES,
           recursive,
           seed,
           pass,
           error_noise,
           sigma2,
           error_plain
           ));
      if (pass == 1) begin
        check(error_noise < error_plain, $sformatf(
              "pass 1: the noise term brings the estimate closer (%0.5f against %0.5f Ts)",
              error_noise,
              error_plain
              ));
      end
      rd(AddrEstStatus, data);
      check(int'(data[31:16]) == clamps_total, $sformatf(
            "pass %0d: EST_STATUS solver clamps %0d, the solver gives %0d",
            pass,
            data[31:16],
            clamps_total
            ));

      // Past the landing before the next pass is looked for
      wait_slots(2 * (LANES + 4) + 16);
      strobes_seen = flags.strobe_edges.size();
      accept = flags.strobe_edges[$] - sb.model.slot0_edge - 1 - longint'(LANES) - 4;
    end
  endtask
endclass

// FACTORY
function automatic tic_test track_test_for(string name, virtual tic_tb_if vif,
                                           longint unsigned seed);
  case (name)
    "track_learn_single": begin
      tic_test_track_learn test = new(vif, seed, name, 1'b0);
      return test;
    end
    "track_learn_dual": begin
      tic_test_track_learn test = new(vif, seed, name, 1'b1);
      return test;
    end
    "track_drift_single": begin
      tic_test_track_drift test = new(vif, seed, name, 1'b0);
      return test;
    end
    "track_drift_dual": begin
      tic_test_track_drift test = new(vif, seed, name, 1'b1);
      return test;
    end
    "acq_sigma2": begin
      tic_test_acq_sigma2 test = new(vif, seed);
      return test;
    end
    default: return null;
  endcase
endfunction
