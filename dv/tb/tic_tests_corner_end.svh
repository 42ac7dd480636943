// CORNER INPUT ENDING INSIDE A WINDOW
// Calibration runs on through a corner input that ends inside a window. That window holds a
// minority of corner input and passes qualification, and neither the late loops nor the late
// tracker may take it. +RANDOM_CORNERS runs the six corner inputs of cal_corners instead, +ROUNDS
// times in a random order, each starting and ending at a random slot.
class tic_test_cal_corner_end extends tic_target_test;
  localparam int Corners = 6;
  localparam int Clipping = 5;
  localparam int LateWindows = 8;  // from the end of the corner to the spur capture
  localparam longint BurstPeriod = 200;
  localparam longint BurstLength = 24;

  bit random_corners;
  int rounds;
  longint window_size;
  tone_t first_tone;
  tic_window seen[$];

  function new(virtual tic_tb_if vif, longint unsigned seed);
    real noise;
    super.new("cal_corner_end", vif, seed);
    noise  = tic_frontend::noise_for_snr(ToneAmplitude, 60.0);
    sigma2 = longint'($floor(256.0 * (noise * noise + 1.0 / 12.0) + 0.5));
    read_overrides();
    random_corners = $test$plusargs("RANDOM_CORNERS");
    rounds = 1;
    void'($value$plusargs("ROUNDS=%d", rounds));
    watchdog_cycles = longint'(frames) + 400000 + longint'(rounds) * 600000;
  endfunction

  // Odd bin near 0.07 fs, at least 0.0035 fs from every multiple of fs/(2M)
  function real first_frequency();
    real spacing = 0.5 / real'(LANES);
    real freq = odd_bin(0.07);
    real distance;
    do begin
      if (random_corners) freq = odd_bin(rng.uniform_range(0.066, 0.074));
      distance = freq - spacing * $floor(freq / spacing + 0.5);
    end while (distance < 0.0035 && distance > -0.0035);
    return freq;
  endfunction

  function input_change_t back_to_first(longint slot);
    return '{slot: slot, group: 0, source: SRC_TONES, tone: first_tone, rms: 0.0};
  endfunction

  function input_change_t corner_change(int corner, longint slot, output string text);
    input_change_t change = back_to_first(slot);
    real half_step = 0.5 / real'(channels);
    real odd = half_step * real'(2 * int'($floor(0.1 / (2.0 * half_step))) + 1);
    case (corner)
      0: begin
        change.tone = '{amp: ToneAmplitude, freq: 1.0 / real'(channels), phase: 0.4};
        text = $sformatf("tone at fs/K = %0.5f fs", change.tone.freq);
      end
      1: begin
        change.tone = '{amp: ToneAmplitude, freq: odd, phase: 0.3};
        text = $sformatf("tone at an odd multiple of fs/(2K), %0.5f fs", odd);
      end
      2: begin
        change.tone = '{amp: ToneAmplitude, freq: 0.49, phase: 0.2};
        text = "tone near fs/2, 0.49 fs";
      end
      3: begin
        change.source = SRC_SILENCE;
        text = "silence";
      end
      4: begin
        change.source = SRC_WHITE;
        change.rms = GaussRms;
        text = $sformatf("white noise only, %0.0f LSB rms", GaussRms);
      end
      default: text = "full-scale clipping bursts on the first tone";
    endcase
    return change;
  endfunction

  // Every window decided until slot last
  task follow(longint last);
    tic_window latest;
    model_sync();
    latest = sb.model.last_decision;
    while (slot_now() < last) begin
      longint left = last - slot_now();
      wait_slots(left < 16 ? int'(left) : 16);
      model_sync();
      if (sb.model.last_decision != latest) begin
        latest = sb.model.last_decision;
        seen.push_back(latest);
      end
    end
  endtask

  function tic_window seen_from(longint first);
    foreach (seen[i]) if (seen[i].first == first) return seen[i];
    return null;
  endfunction

  function string window_text(tic_window w);
    return $sformatf(
        "window %0d..%0d: reasons %07b, loops %0d, tracker %0d took %0d",
        w.first,
        w.last,
        w.reasons[0],
        w.loops_ran[0],
        w.tracker_ran[0],
        w.tracker_took[0]
    );
  endfunction

  // Tone at fs/M from the first slot s0 of a window for six windows and the first tail slots of
  // the seventh, then the first tone again
  task end_case();
    int tail = (LANES == 32) ? 70 : 90;
    tone_t corner = '{amp: ToneAmplitude, freq: 1.0 / real'(channels), phase: 0.4};
    longint s0;
    longint stop;
    real worst;
    bit ok;

    model_sync();
    s0 = sb.model.window.first;
    while (s0 < slot_now() + 2 * window_size) s0 += window_size;
    stop = s0 + 6 * window_size + longint'(tail);
    env.fe.schedule_input('{slot: slot_edge(s0), group: 0, source: SRC_TONES, tone: corner,
                          rms: 0.0});
    env.fe.schedule_input(back_to_first(slot_edge(stop)));
    note($sformatf("tone at fs/M = %0.5f fs on slots %0d to %0d", corner.freq, s0, stop - 1));
    seen.delete();
    follow(stop + LateWindows * window_size);
    measure_spurs("corner_end", 8192, worst, ok, 0);

    // The windows of the case
    for (int j = 0; j < 8; j++) begin
      tic_window w = seen_from(s0 + longint'(j) * window_size);
      check(w != null, $sformatf(
            "window %0d of the case starts on slot %0d", j, s0 + longint'(j) * window_size));
      if (w == null) continue;
      note(window_text(w));
      if (j < 6)
        check(!w.passed[0], $sformatf(
              "window %0d holds only the tone at fs/M and fails qualification (reasons %07b)",
              j,
              w.reasons[0]
              ));
      else
        check(w.passed[0] && w.loops_ran[0], $sformatf(
              "window %0d with %0d slots of the tone at fs/M passes and the loops run on it",
              j,
              j == 6 ? tail : 0
              ));
    end
    check(ok && worst <= SpurLimit, $sformatf(
          "spurs at or below %0.0f dBc %0d windows after the tone at fs/M ends (worst %0.2f dBc)",
          SpurLimit,
          LateWindows,
          worst
          ));
    note($sformatf(
         "SUMMARY corner_end %0d seed %0d tone %0.5f tail %0d worst %0.2f",
         LANES,
         seed,
         first_tone.freq,
         tail,
         worst
         ));
  endtask

  // One corner input from a random slot to a random slot while calibration runs
  task random_corner(int round, int corner);
    longint first = slot_now() + longint'(rng.range(64, 64 + int'(window_size)));
    longint stop = first + longint'(rng.range(2 * int'(window_size), 24 * int'(window_size)));
    string text;
    tic_window holding_end = null;
    int whole = 0;
    int failed = 0;
    real worst;
    bit ok;

    env.fe.schedule_input(corner_change(corner, slot_edge(first), text));
    if (corner == Clipping) begin
      for (longint s = first; s < stop; s += BurstPeriod) begin
        longint length = stop - s < BurstLength ? stop - s : BurstLength;
        env.fe.add_burst(slot_edge(s), length, 3.0);
      end
    end
    env.fe.schedule_input(back_to_first(slot_edge(stop)));
    note($sformatf(
         "round %0d corner %0d: %s on slots %0d to %0d", round, corner, text, first, stop - 1));
    seen.delete();
    follow(stop + LateWindows * window_size);
    measure_spurs($sformatf("round%0d_corner%0d", round, corner), 8192, worst, ok, 0);

    foreach (seen[i]) begin
      if (seen[i].first >= first && seen[i].last < stop) begin
        whole++;
        if (!seen[i].passed[0]) failed++;
      end
      if (seen[i].first < stop && seen[i].last >= stop) holding_end = seen[i];
    end
    if (holding_end != null) note({"window that holds the end: ", window_text(holding_end)});
    check(failed > 0, $sformatf(
          "round %0d corner %0d (%s): %0d of %0d windows inside the corner fail qualification",
          round,
          corner,
          text,
          failed,
          whole
          ));
    check(ok && worst <= SpurLimit, $sformatf(
          "round %0d corner %0d (%s): spurs at or below %0.0f dBc %0d windows after its end (worst %0.2f dBc)",
          round,
          corner,
          text,
          SpurLimit,
          LateWindows,
          worst
          ));
    note($sformatf(
         "SUMMARY corner_end %0d seed %0d round %0d corner %0d first %0d stop %0d end_in_window %0d worst %0.2f",
         LANES,
         seed,
         round,
         corner,
         first,
         stop,
         holding_end == null ? -1 : stop - holding_end.first,
         worst
         ));
  endtask

  virtual task body();
    real worst;
    bit  ok;
    impairments(tic_frontend::noise_for_snr(ToneAmplitude, 60.0));
    first_tone = '{
        amp: ToneAmplitude,
        freq: first_frequency(),
        phase: rng.uniform_range(0.0, 6.28)
    };
    for (int g = 0; g < GROUPS; g++) begin
      env.fe.set_silence(g);
      env.fe.add_tone(g, first_tone.amp, first_tone.freq, first_tone.phase);
    end
    print_mismatch();
    hw_reset();
    enter_mode(1'b0);
    check_step_assumption();
    configure_cal(1);
    window_size = longint'(1) << est_window;
    run_frames(slot_now(), frames, "converging");
    measure_spurs("converged", 8192, worst, ok);
    check(ok && worst <= SpurLimit, $sformatf(
          "converged on the tone at %0.5f fs (worst %0.2f dBc)", first_tone.freq, worst));

    if (!random_corners) begin
      end_case();
      return;
    end

    // Each round takes the corners in an order of its own, because an error that one corner
    // leaves would show in the spurs after every corner that follows it.
    for (int round = 0; round < rounds; round++) begin
      int order[Corners];
      for (int i = 0; i < Corners; i++) order[i] = i;
      for (int i = Corners - 1; i > 0; i--) begin
        int j = rng.range(0, i);
        int kept = order[i];
        order[i] = order[j];
        order[j] = kept;
      end
      foreach (order[i]) random_corner(round, order[i]);
    end
  endtask
endclass

function automatic tic_test corner_end_test_for(string name, virtual tic_tb_if vif,
                                                longint unsigned seed);
  if (name == "cal_corner_end") begin
    tic_test_cal_corner_end t = new(vif, seed);
    return t;
  end
  return null;
endfunction
