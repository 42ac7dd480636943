// DESIGN REVIEW CASES

class tic_review_test extends tic_track_test;
  function new(string test_name, virtual tic_tb_if vif, longint unsigned seed, bit dual_mode);
    super.new(test_name, vif, seed);
    dual = dual_mode;
  endfunction

  // Tones of the run, one per group, swapped on even seeds
  task set_tones(real amplitude, real first, real second);
    for (int g = 0; g < GROUPS; g++) begin
      real freq = ((g == 0) == (seed % 2 == 1)) ? first : second;
      env.fe.set_silence(g);
      env.fe.add_tone(g, amplitude, freq, rng.uniform_range(0.0, 6.28));
      note($sformatf("group %0d: tone at %0.5f fs, %0.1f LSB", g, freq, amplitude));
    end
  endtask

  // Sampling error left on every channel relative to the reference, d at its limit and codes at a
  // rail, one line per group
  task print_left(string tag, output real worst, output int limited, output int railed);
    worst   = 0.0;
    limited = 0;
    railed  = 0;
    for (int g = 0; g < groups; g++) begin
      real error[$];
      int skew[$];
      int code[$];
      int step[$];
      string lefts = "";
      string codes = "";
      relative_errors(g, error, skew);
      read_group(g, code, skew, step);
      for (int c = 0; c < channels; c++) begin
        if (magnitude(error[c]) > worst) worst = magnitude(error[c]);
        if (skew[c] >= SKEW_LIMIT || skew[c] <= -SKEW_LIMIT) limited++;
        if (code[c] == 0 || code[c] == 127) railed++;
        lefts = {lefts, $sformatf(" %0.5f", error[c])};
        codes = {codes, $sformatf(" %0d", code[c])};
      end
      note($sformatf("%s group %0d: left%s Ts, codes%s", tag, g, lefts, codes));
    end
  endtask

  // Passes done by every group, from EST_STATUS
  task read_passes(output int passes[GROUPS], output int state[GROUPS]);
    bit [31:0] data;
    rd(AddrEstStatus, data);
    passes[0] = int'(data[7:4]);
    passes[1] = int'(data[11:8]);
    state[0]  = int'(data[1:0]);
    state[1]  = int'(data[3:2]);
  endtask

  // One line after every acquisition pass until every group tracks, checked for d at its limit
  task follow_passes(longint limit, output bit reached);
    int seen[GROUPS] = '{0, 0};
    int passes[GROUPS];
    int state[GROUPS];
    real worst;
    int limited;
    int railed;
    reached = 0;
    for (longint waited = 0; waited <= limit && !reached; waited += longint'(window)) begin
      read_passes(passes, state);
      reached = 1;
      for (int g = 0; g < groups; g++) begin
        if (state[g] != StateTrack) reached = 0;
        if (passes[g] != seen[g]) begin
          seen[g] = passes[g];
          print_left($sformatf("pass %0d of group %0d,", passes[g], g), worst, limited, railed);
          check(limited == 0, $sformatf(
                "group %0d pass %0d: no d at the limit of the digital range (%0d)",
                g,
                passes[g],
                limited
                ));
        end
      end
      if (!reached) wait_slots(window);
    end
  endtask
endclass

// 1. FREEZE BETWEEN A STROBE AND ITS LANDING
// Acquisition passes on short blocks give an automatic event every few windows, tracking events
// follow a skew step on one channel per group, and a software move is released and frozen again.
// Freeze completes on an edge from the slot after the strobe to the landing slot. The event must
// still land with its held pairs, FREEZE_ACK must wait for the landing, and nothing may move while
// freeze holds.
class tic_test_freeze_landing extends tic_review_test;
  localparam int Settle = 5;
  localparam int HoldWindows = 8;
  localparam int Cases = 3;
  localparam real Jump = 0.004;  // Ts
  int placed[3];

  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name, bit dual_mode);
    super.new(test_name, vif, seed, dual_mode);
    acq_settled = 2;
    block_log2  = 10;
    acq_passes  = 8;
    track_init  = 4;
    track_floor = 6;
    read_track_overrides();
    watchdog_cycles = 6 * longint'(Frames);
    foreach (placed[kind]) placed[kind] = 0;
  endfunction

  function string kind_name(event_kind_e kind);
    case (kind)
      EVENT_ACQUIRE: return "acquisition event";
      EVENT_TRACK: return "tracking event";
      default: return "software move";
    endcase
  endfunction

  // Edge by edge until the model holds an accepted event of the kind that has not been strobed
  task wait_accepted(event_kind_e kind, longint limit, output bit found);
    found = 0;
    for (longint i = 0; i < limit && !found; i++) begin
      model_sync();
      found = sb.model.event_busy && !sb.model.event_cal && !sb.model.event_strobed &&
          sb.model.event_kind == kind;
      if (!found) @(vif.drv_cb);
    end
  endtask

  // Offsets, gains, skews, codes and steps of every lane and the passes done
  task read_state(output int values[$]);
    bit [31:0] data;
    values.delete();
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_OFFSET + 4 * l, data);
      values.push_back(int'(data));
      rd(BASE_GAIN + 4 * l, data);
      values.push_back(int'(data));
      rd(BASE_SKEW + 4 * l, data);
      values.push_back(int'(data));
      rd(BASE_TRIM_CODE + 4 * l, data);
      values.push_back(int'(data));
      rd(BASE_TRIM_STEP + 4 * l, data);
      values.push_back(int'(data));
    end
    rd(AddrEstStatus, data);
    values.push_back(int'(data[15:0]));
  endtask

  // The event accepted in the model: freeze completes between its strobe and its landing
  task freeze_case(event_kind_e kind);
    longint accept = sb.model.event_accept_slot;
    longint strobe = accept + longint'(MOVE_PREP);
    longint land = strobe + 1 + longint'(Settle);
    int delay = rng.range(1, Settle);
    longint freeze_edge = slot_edge(strobe) + 1 + longint'(delay);
    bit mask[LANES];
    int held[LANES];
    int codes[LANES];
    int lanes = 0;
    int strobes;
    int earlier[$];
    int later[$];
    int differ = 0;
    longint ack_edge = -1;
    longint first_edge = -1;
    bit [31:0] first_status;
    bit [31:0] data;
    string tag = kind_name(kind);

    for (int l = 0; l < LANES; l++) begin
      mask[l]  = sb.model.event_mask[l];
      held[l]  = sb.model.event_skew[l];
      codes[l] = sb.model.event_code[l];
      if (mask[l]) lanes++;
    end
    if (edge_now() >= freeze_edge - 5) begin
      note($sformatf("%s accepted on slot %0d seen too late, not placed", tag, accept));
      return;
    end
    wr_at(ADDR_CTRL, 32'h1, freeze_edge);
    model_sync();
    if (!sb.model.event_strobed || sb.model.event_strobe_slot != strobe) begin
      note($sformatf("%s accepted on slot %0d strobed late, not counted", tag, accept));
      wait_event_done(200);
      freeze(0);
      return;
    end

    // FREEZE_ACK only after the landing
    for (int i = 0; i < 40 && ack_edge < 0; i++) begin
      rd(ADDR_STATUS, data);
      if (i == 0) begin
        first_edge   = env.apb.last_edge;
        first_status = data;
      end
      if (data[3]) ack_edge = env.apb.last_edge;
    end
    check(ack_edge > slot_edge(land), $sformatf(
          "%s: FREEZE_ACK at edge %0d, after landing slot %0d (edge %0d)",
          tag,
          ack_edge,
          land,
          slot_edge(
              land
          )
          ));
    if (first_edge <= slot_edge(land))
      check(first_status[4] && !first_status[3], $sformatf(
            "%s: STATUS %08h at edge %0d before the landing, TRIM_BUSY and no FREEZE_ACK",
            tag,
            first_status,
            first_edge
            ));

    // Landed as scheduled with the held pairs
    model_sync();
    check(sb.model.land_slots.size() > 0 && sb.model.land_slots[$] == land, $sformatf(
          "%s strobed on slot %0d, freeze at edge S + %0d, lands on slot %0d",
          tag,
          strobe,
          1 + delay,
          land
          ));
    check(flags.strobe_edges.size() > 0 && flags.strobe_edges[$] == slot_edge(strobe + 1),
          $sformatf("%s: trim_update_o after strobe slot %0d", tag, strobe));
    for (int l = 0; l < LANES; l++) begin
      if (!mask[l]) continue;
      rd_expect(BASE_SKEW + 4 * l, 32'(held[l]));
      rd_expect(BASE_TRIM_CODE + 4 * l, 32'(codes[l]));
      check(env.fe.code[int'(map[l])] == codes[l], $sformatf(
            "%s: lane %0d runs code %0d at the converter", tag, map[l], codes[l]));
    end

    // Nothing moves while frozen
    strobes = flags.strobe_edges.size();
    read_state(earlier);
    wait_slots(HoldWindows * window);
    read_state(later);
    foreach (later[i]) if (later[i] != earlier[i]) differ++;
    check(differ == 0, $sformatf(
          "%s: %0d coefficient, code, step or status words moved in %0d frozen windows",
          tag,
          differ,
          HoldWindows
          ));
    check(flags.strobe_edges.size() == strobes, $sformatf(
          "%s: no strobe while frozen (%0d)", tag, flags.strobe_edges.size() - strobes));
    freeze(0);
    placed[kind]++;
    note($sformatf(
         "%s of %0d lanes accepted on slot %0d, freeze at edge S + %0d, landed on slot %0d",
         tag,
         lanes,
         accept,
         1 + delay,
         land
         ));
  endtask

  // A move of one code on two channels, written while frozen and released at once
  task move_case();
    bit found;
    model_sync();
    if (sb.model.event_busy) wait_event_done(2000);
    freeze_wait(1);
    for (int l = 0; l < LANES; l++) begin
      int code = sb.model.code[sb.model.mode][l];
      if (l == (est_ref + 1) % channels || l == (est_ref + 2) % channels)
        code = (code > 64) ? code - 1 : code + 1;
      wr(BASE_TRIM_STAGE + 4 * l, 32'(code));
    end
    wr(ADDR_ERR, 32'h3F);
    wr(ADDR_TRIM_MOVE, 1);
    freeze(0);
    wait_accepted(EVENT_SOFTWARE, 4, found);
    check(found, "software move accepted while frozen");
    if (found) freeze_case(EVENT_SOFTWARE);
  endtask

  // After acquisition d stays within half a step, so a tracking event needs the sampling error of
  // one channel per group moved past the threshold
  task push_skews(int round);
    for (int g = 0; g < groups; g++) begin
      int  c = (reference() + 1 + round) % channels;
      real jump = (round % 2 == 0) ? Jump : -Jump;
      if (c == reference()) c = (c + 1) % channels;
      env.fe.skew[lane_of(g, c)] += jump;
      note($sformatf("group %0d channel %0d: skew moved by %0.4f Ts", g, c, jump));
    end
  endtask

  virtual task body();
    bit found;
    bit reached;
    impairments(tic_frontend::noise_for_snr(ToneAmplitude, 60.0));
    set_tones(ToneAmplitude, odd_bin(0.09), odd_bin(0.17));
    hw_reset();
    enter_mode(dual);
    set_settle(Settle);
    configure_cal(1);

    for (int i = 0; i < Cases; i++) begin
      wait_accepted(EVENT_ACQUIRE, longint'(Frames), found);
      if (!found) break;
      freeze_case(EVENT_ACQUIRE);
    end
    move_case();

    wait_state(StateTrack, 2 * Frames, reached);
    check(reached, "every group in TRACK");
    wr(AddrTrimThreshold, 1048);
    for (int i = 0; i < Cases && reached; i++) begin
      push_skews(i);
      wait_accepted(EVENT_TRACK, longint'(Frames) / 2, found);
      if (!found) break;
      freeze_case(EVENT_TRACK);
    end
    for (int kind = 0; kind < 3; kind++)
      check(placed[kind] > 0, $sformatf(
            "freeze placed between strobe and landing of %0d %ss",
            placed[kind],
            kind_name(
                event_kind_e'(kind)
            )
            ));
  endtask
endclass

// 2. WORST-CASE SKEWS FROM THE PINNED REFERENCE
// The reference channel sits at +0.06 Ts and two others at -0.06 Ts, one with an exact trim step and
// one with a step 20% short, so that the codes must take 0.09 Ts of the 0.12 Ts. Every acquisition
// pass is printed. After acquisition every channel must be within the digital range of the
// reference with d off its limit, and the spurs must meet the target after 2^17 frames. A
// calibration reset then restarts acquisition, and the target must be met again 2^17 frames later.
class tic_test_worst_skew extends tic_review_test;
  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name, bit dual_mode);
    super.new(test_name, vif, seed, dual_mode);
    read_track_overrides();
    watchdog_cycles = 2 * longint'(frames) + 300000;
  endfunction

  task place_skews();
    for (int g = 0; g < groups; g++) begin
      int exact = (reference() + 1) % channels;
      int short = (reference() + channels / 2) % channels;
      env.fe.skew[lane_of(g, reference())] = 0.06;
      env.fe.skew[lane_of(g, exact)] = -0.06;
      env.fe.step_error[lane_of(g, exact)] = 0.0;
      env.fe.skew[lane_of(g, short)] = -0.06;
      env.fe.step_error[lane_of(g, short)] = -0.2;
      note($sformatf(
           "group %0d: reference channel %0d at +0.06 Ts, channel %0d at -0.06 Ts with an exact step, channel %0d at -0.06 Ts with a step 20%% short",
           g,
           reference(),
           exact,
           short
           ));
    end
  endtask

  virtual task body();
    bit reached;
    bit ok;
    real worst;
    real spur;
    int limited;
    int railed;
    longint start;
    bit [31:0] data;
    impairments(tic_frontend::noise_for_snr(ToneAmplitude, 60.0));
    set_tones(ToneAmplitude, odd_bin(0.1), odd_bin(0.23));
    hw_reset();
    enter_mode(dual);
    place_skews();
    print_mismatch();
    check_step_assumption();
    configure_cal(1);
    start = slot_now();

    follow_passes(longint'(frames), reached);
    check(reached, "every group in TRACK");
    print_left("after acquisition,", worst, limited, railed);
    check(worst <= 0.03 && limited == 0, $sformatf(
          "after acquisition every channel within 0.03 Ts of the reference (%0.5f), %0d d at the limit",
          worst,
          limited
          ));
    note($sformatf("%0d codes at a rail after acquisition", railed));

    run_frames(start, frames, "converging");
    measure_spurs("converged", 8192, spur, ok);
    print_left("at the end,", worst, limited, railed);
    for (int g = 0; g < groups; g++) print_channels(g);
    check(ok && spur <= SpurLimit, $sformatf(
          "spurs at or below %0.0f dBc after %0d frames (worst %0.2f dBc)", SpurLimit, frames, spur
          ));
    note($sformatf(
         "SUMMARY worst_skew %0d %s seed %0d worst %0.2f left %0.5f",
         LANES,
         mode_name(),
         seed,
         spur,
         worst
         ));

    // CALIBRATION RESET AFTER CONVERGENCE
    wr(ADDR_CTRL, 32'h2);
    for (int i = 0; i < 100; i++) begin
      wait_slots(4);
      rd(ADDR_STATUS, data);
      if (!data[4]) break;
    end
    wait_slots(8);
    rd(AddrEstStatus, data);
    check(data[3:0] == 0 && data[11:4] == 0, $sformatf(
          "EST_STATUS %08h after the calibration reset: SETTLE, no passes", data));
    for (int l = 0; l < LANES; l++) begin
      rd_expect(BASE_TRIM_CODE + 4 * l, 32'd64);
      rd_expect(BASE_SKEW + 4 * l, 32'd0);
      rd_expect(BASE_TRIM_STEP + 4 * l, 32'(STEP_RESET));
    end
    start = slot_now();
    follow_passes(longint'(frames), reached);
    check(reached, "every group in TRACK again after the calibration reset");
    run_frames(start, frames, "after the calibration reset");
    measure_spurs("after_reset", 8192, spur, ok);
    print_left("after the calibration reset,", worst, limited, railed);
    check(ok && spur <= SpurLimit, $sformatf(
          "spurs at or below %0.0f dBc %0d frames after the calibration reset (worst %0.2f dBc)",
          SpurLimit,
          frames,
          spur
          ));
  endtask
endclass

// 3. GAIN AND OFFSET MISMATCH AT A LOW INPUT LEVEL
// Tones at -19 dBFS, at 0.02 fs and 0.1 fs, gains of +2, +2, -2 and -2% around each group, offsets
// of +16 and -16 LSB in turn (or drawn within 16 LSB with +RANDOM_OFFSETS), and skews within
// 0.06 Ts. The converter noise is that of 60 dB SNR on the tone, below the quantization noise at this
// level, so the spur target does not apply. No code of a group may move while it settles, no pass
// may drive a code to a rail, and the skews must be found within TRIM_THRESHOLD by 2^17 frames.
class tic_test_low_level extends tic_review_test;
  localparam real LowAmplitude = 229.3;  // -19 dBFS
  localparam real GainStep = 0.02;
  localparam real OffsetStep = 16.0;
  bit random_offsets;

  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name, bit dual_mode);
    super.new(test_name, vif, seed, dual_mode);
    read_track_overrides();
    random_offsets  = $test$plusargs("RANDOM_OFFSETS");
    watchdog_cycles = longint'(frames) + 200000;
  endfunction

  task place_mismatch();
    for (int g = 0; g < groups; g++) begin
      for (int c = 0; c < channels; c++) begin
        int p = lane_of(g, c);
        env.fe.gain[p] = 1.0 + (((c / 2) % 2 == 0) ? GainStep : -GainStep);
        if (!random_offsets) env.fe.offset[p] = (c % 2 == 0) ? OffsetStep : -OffsetStep;
      end
    end
  endtask

  // Every window until every group tracks, the codes of a group still in SETTLE must be those at
  // the start
  task settle_phase(output bit reached);
    trim_code_t [LANES-1:0] pins = vif.trim_code;
    int passes[GROUPS];
    int state[GROUPS];
    bit left_settle[GROUPS] = '{0, 0};
    int railed;
    int limited;
    real worst;
    reached = 0;
    for (
        longint waited = 0; waited <= longint'(frames) && !reached; waited += longint'(window)
    ) begin
      read_passes(passes, state);
      reached = 1;
      for (int g = 0; g < groups; g++) begin
        if (state[g] != StateTrack) reached = 0;
        if (state[g] == 0) begin
          int moved = 0;
          for (int c = 0; c < channels; c++)
          if (vif.trim_code[lane_of(g, c)] != pins[lane_of(g, c)]) moved++;
          check(moved == 0, $sformatf(
                "group %0d: no code moves while it settles (%0d moved)", g, moved));
        end else if (!left_settle[g]) begin
          left_settle[g] = 1;
          note($sformatf("group %0d out of SETTLE by slot %0d", g, slot_now()));
          print_offsets_gains(g);
        end
      end
      if (!reached) wait_slots(window);
    end
    print_left("after acquisition,", worst, limited, railed);
    check(railed == 0 && limited == 0, $sformatf(
          "after acquisition no code at a rail (%0d) and no d at the limit (%0d)", railed, limited
          ));
  endtask

  // Offset (LSB) and gain errors left against the front end, relative to each group's mean
  task print_offsets_gains(int g);
    bit [31:0] data;
    real offset_error[$];
    real gain_error[$];
    real offset_mean = 0.0;
    real gain_mean = 0.0;
    string text = "";
    for (int c = 0; c < channels; c++) begin
      int l = g * channels + c;
      int p = lane_of(g, c);
      rd(BASE_OFFSET + 4 * l, data);
      offset_error.push_back(real'(int'($signed(data))) / 16.0 - env.fe.offset[p]);
      rd(BASE_GAIN + 4 * l, data);
      gain_error.push_back((1.0 + real'(int'($signed(data))) / 262144.0) * env.fe.gain[p] - 1.0);
      offset_mean += offset_error[c] / real'(channels);
      gain_mean += gain_error[c] / real'(channels);
    end
    for (int c = 0; c < channels; c++)
      text = {
        text, $sformatf(" %0.2f/%0.5f", offset_error[c] - offset_mean, gain_error[c] - gain_mean)
      };
    note($sformatf("group %0d: offset (LSB) and gain errors as it leaves SETTLE:%s", g, text));
  endtask

  virtual task body();
    bit reached;
    real worst;
    int limited;
    int railed;
    longint start;
    string offsets = "alternating";
    impairments(tic_frontend::noise_for_snr(LowAmplitude, 60.0));
    set_tones(LowAmplitude, odd_bin(0.02), odd_bin(0.1));
    hw_reset();
    enter_mode(dual);
    place_mismatch();
    print_mismatch();
    check_step_assumption();
    configure_cal(1);
    start = slot_now();

    settle_phase(reached);
    check(reached, "every group in TRACK");
    run_frames(start, frames, "converging");
    print_left("at the end,", worst, limited, railed);
    for (int g = 0; g < groups; g++) print_channels(g);
    check(worst <= real'(trim_threshold) / Ts && railed == 0, $sformatf(
          "after %0d frames every channel within %0.4f Ts of the reference (%0.5f), %0d codes at a rail",
          frames,
          real'(trim_threshold) / Ts,
          worst,
          railed
          ));
    if (random_offsets) offsets = "random";
    note($sformatf(
         "SUMMARY low_level %0d %s seed %0d offsets %s left %0.5f",
         LANES,
         mode_name(),
         seed,
         offsets,
         worst
         ));
  endtask
endclass

// 4. NOISE ONLY OVER A LONG RUN
// White noise on every group from reset, at two levels, for 2^17 frames. No window may qualify, so
// QUAL_COUNT stays at zero, every group stays in SETTLE, the working set stays at zero and only the
// reset and switch strobes go out.
class tic_test_noise_only extends tic_review_test;
  localparam real LowRms = 90.0;

  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name, bit dual_mode);
    super.new(test_name, vif, seed, dual_mode);
    read_track_overrides();
    watchdog_cycles = longint'(frames) + 100000;
  endfunction

  virtual task body();
    bit [31:0] data;
    bit [31:0] lag_fails[GROUPS];
    int strobes;
    int moved = 0;
    int reads = 0;
    longint start;
    impairments(1.0);
    hw_reset();
    enter_mode(dual);
    env.fe.set_white(0, GaussRms);
    env.fe.set_white(1, LowRms);
    configure_cal(1);
    strobes = flags.strobe_edges.size();
    start   = slot_now();
    foreach (lag_fails[g]) lag_fails[g] = 0;

    for (longint mark = 1 << est_window; mark <= longint'(frames); mark += 1 << est_window) begin
      wait_slot(start + mark);
      rd(ADDR_QUAL_COUNT, data);
      check(data == 0, $sformatf("QUAL_COUNT %08h after %0d frames of noise", data, mark));
      rd(ADDR_QUAL_STATUS, data);
      for (int g = 0; g < groups; g++) begin
        check(!data[8*g+7], $sformatf("group %0d not qualified after %0d frames", g, mark));
        if (data[8*g+2]) lag_fails[g]++;
      end
      reads++;
    end
    rd(AddrEstStatus, data);
    check(data[3:0] == 0 && data[11:4] == 0, $sformatf(
          "EST_STATUS %08h: every group in SETTLE with no pass", data));
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_OFFSET + 4 * l, data);
      if (data != 0) moved++;
      rd(BASE_GAIN + 4 * l, data);
      if (data != 0) moved++;
      rd(BASE_SKEW + 4 * l, data);
      if (data != 0) moved++;
      rd(BASE_TRIM_CODE + 4 * l, data);
      if (data != 64) moved++;
    end
    check(moved == 0, $sformatf("%0d coefficients or codes moved on noise", moved));
    check(flags.strobe_edges.size() == strobes, $sformatf(
          "no trim strobe on noise (%0d)", flags.strobe_edges.size() - strobes));
    for (int g = 0; g < groups; g++)
      note($sformatf(
           "group %0d: %0d of %0d decisions read failed the lag ratio", g, lag_fails[g], reads));
  endtask
endclass

function automatic tic_test review_test_for(string name, virtual tic_tb_if vif,
                                            longint unsigned seed);
  bit dual_mode = name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_dual";
  case (name)
    "freeze_landing_single", "freeze_landing_dual": begin
      tic_test_freeze_landing t = new(vif, seed, name, dual_mode);
      return t;
    end
    "worst_skew_single", "worst_skew_dual": begin
      tic_test_worst_skew t = new(vif, seed, name, dual_mode);
      return t;
    end
    "low_level_single", "low_level_dual": begin
      tic_test_low_level t = new(vif, seed, name, dual_mode);
      return t;
    end
    "noise_only_single", "noise_only_dual": begin
      tic_test_noise_only t = new(vif, seed, name, dual_mode);
      return t;
    end
    default: return null;
  endcase
endfunction
