// CALIBRATION RESET, GENERATION AND LATE TRACKER HAZARDS

class tic_hazard_test extends tic_audit_test;
  function new(string test_name, virtual tic_tb_if vif, longint unsigned seed);
    super.new(test_name, vif, seed);
  endfunction

  function int flagged_slots(longint first, longint last);
    return flags.flagged_between(slot_edge(first + PIPE_LATENCY), slot_edge(last + PIPE_LATENCY));
  endfunction

  function bit strobed_on(longint n);
    foreach (sb.model.strobe_slots[i]) if (sb.model.strobe_slots[i] == n) return 1;
    return 0;
  endfunction

  // First slot from n on with two free banks, on the ring as the model holds it. Only expirations
  // change it while no commit can come.
  function longint two_free_from(longint n);
    for (longint s = n; s < n + 64; s++) begin
      int count = 0;
      for (int b = 0; b < BANK_COUNT; b++)
      if (b != sb.model.cur && sb.model.held_until[b] <= s) count++;
      if (count >= 2) return s;
    end
    return -1;
  endfunction

  task est_ref_write(int channel);
    set_est(1, 6, 7, 0, channel);
  endtask

  task plane_setup(int passes);
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ACQ_PASSES, 32'(passes));
    est_ref_write(0);
  endtask
endclass

// 1. CALIBRATION RESET HELD PAST A LANDING
// A calibration reset requested on the slot before the landing of a strobed event cancels the
// landing commit. When a sync commit on the landing slot delays the reset, the analog step still
// arrives on the landing slot, so that slot and the slots up to the reset are flagged. The reset
// taken on or before the landing slot flags only its own slots.
class tic_test_hazard_cal_landing extends tic_hazard_test;
  typedef enum int {
    HELD_BY_SYNC = 0,
    ON_LANDING = 1,
    BEFORE_LANDING = 2
  } placement_e;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("hazard_cal_landing", vif, seed);
    watchdog_cycles = 400000;
  endfunction

  // Flags of the slots around a reset taken on slot take after a landing due on slot land
  task expect_flags(longint land, longint take, int settle, string tag);
    longint first = land < take ? land : take;
    longint last = take + 1 + longint'(settle);
    int count;
    wait_slot(last + PIPE_LATENCY + 4);
    model_sync();
    check(sb.model.event_cal && sb.model.event_strobe_slot == take, $sformatf(
          "%s: calibration reset taken on slot %0d (model %0d)",
          tag,
          take,
          sb.model.event_strobe_slot
          ));
    foreach (sb.model.commits[i])
    if (sb.model.commits[i].slot == land)
      check(!sb.model.commits[i].landed, $sformatf("%s: no landing commit on slot %0d", tag, land));
    check(flagged_slots(first - 1, first - 1) == 0, $sformatf(
          "%s: slot %0d before the landing unflagged", tag, first - 1));
    count = flagged_slots(first, last);
    check(longint'(count) == last - first + 1, $sformatf(
          "%s: slots %0d to %0d flagged, %0d of %0d beats seen flagged",
          tag,
          first,
          last,
          count,
          last - first + 1
          ));
    check(flagged_slots(last + 1, last + 1) == 0, $sformatf(
          "%s: slot %0d after the reset's landing unflagged", tag, last + 1));
    note($sformatf("%s: landing slot %0d, reset taken on %0d, slots %0d to %0d flagged", tag, land,
                   take, first, last));
  endtask

  // The case that showed the hole: TRIM_STAGE[1] = 66, TRIM_MOVE at edge 48, APPLY 0x101 while the
  // event is busy, CTRL = 3 at edge landing - 1 and a frame sync on the landing slot
  task first_case();
    longint accept = 48;
    longint land = accept + MOVE_PREP + 1 + 4;
    flags.clear();
    freeze(1);
    wr(BASE_TRIM_STAGE + 4, 32'd66);
    wr_at(ADDR_TRIM_MOVE, 1, slot_edge(accept));
    wr_at(ADDR_APPLY, 32'h101, slot_edge(accept + 8));
    env.traffic.sync_at(slot_edge(land));
    wr_at(ADDR_CTRL, 32'h3, slot_edge(land - 1));
    expect_flags(land, land + 1, 4, "move, reset held by the sync");
    check(strobed_on(accept + MOVE_PREP), $sformatf("move strobed on slot %0d", accept + MOVE_PREP
          ));
    foreach (sb.model.commits[i])
    if (sb.model.commits[i].slot == land)
      check(sb.model.commits[i].applied == 3'b001 && !sb.model.commits[i].landed, $sformatf(
            "sync commit of the offset apply on slot %0d", land));
    rd_expect(BASE_TRIM_CODE + 4, 64);
    rd_expect(BASE_SKEW + 4, 0);
  endtask

  task move_case(placement_e placement, int settle);
    longint accept;
    longint strobe;
    longint land;
    longint take;
    int moved[$];
    string tag = $sformatf("move, S = %0d, %0s", settle, placement.name());
    set_settle(settle);
    stage_random(LANES, 0, 600, 6000);
    stage_move(moved);
    freeze(1);
    wr(ADDR_ERR, 32'h3F);
    wait_slots(24);
    model_sync();
    accept = slot_now() + 8;
    strobe = two_free_from(accept + MOVE_PREP);
    check(strobe >= 0, $sformatf("%s: two banks free after the move", tag));
    if (strobe < 0) return;
    land = strobe + 1 + longint'(settle);
    flags.clear();
    wr_at(ADDR_TRIM_MOVE, 1, slot_edge(accept));
    case (placement)
      HELD_BY_SYNC: begin
        wr(ADDR_APPLY, 32'h100 | 32'(rng.range(1, 3)));
        env.traffic.sync_at(slot_edge(land));
        take = land + 1;
        wr_at(ADDR_CTRL, 32'h3, slot_edge(land - 1));
      end
      ON_LANDING: begin
        take = land;
        wr_at(ADDR_CTRL, 32'h3, slot_edge(land - 1));
      end
      default: begin
        take = land - longint'(rng.range(1, settle));
        wr_at(ADDR_CTRL, 32'h3, slot_edge(take - 1));
      end
    endcase
    expect_flags(land, take, settle, tag);
    check(strobed_on(strobe), $sformatf("%s: move strobed on slot %0d", tag, strobe));
    foreach (moved[i]) begin
      rd_expect(BASE_TRIM_CODE + 4 * moved[i], 64);
      rd_expect(BASE_SKEW + 4 * moved[i], 0);
    end
    wait_slots(40);
  endtask

  // Acquisition event of a solved pass, a frame sync on its landing slot with an offset apply
  // armed after the request, and the calibration reset requested on the slot before the landing
  task automatic_case(int settle);
    tic_window w;
    longint k;
    longint strobe;
    longint land;
    string tag = $sformatf("acquisition event, S = %0d", settle);
    set_settle(settle);
    freeze(0);
    wr(ADDR_ERR, 32'h3F);
    wait_solved(w);
    if (w == null) return;
    k = w.last + EVENT_EDGE;
    wait_slot(k + 2);
    model_sync();
    check(sb.model.event_busy && sb.model.event_kind == EVENT_ACQUIRE, $sformatf(
          "%s: the pass's event is accepted at edge %0d", tag, k));
    if (!sb.model.event_busy) return;
    strobe = two_free_from(k + MOVE_PREP);
    check(strobe >= 0, $sformatf("%s: two banks free after the request", tag));
    if (strobe < 0) return;
    land = strobe + 1 + longint'(settle);
    flags.clear();
    wr(ADDR_APPLY, 32'h101);
    env.traffic.sync_at(slot_edge(land));
    wr_at(ADDR_CTRL, 32'h2, slot_edge(land - 1));
    expect_flags(land, land + 1, settle, tag);
    check(strobed_on(strobe), $sformatf("%s: pass strobed on slot %0d", tag, strobe));
    for (int l = 0; l < LANES; l++) rd_expect(BASE_TRIM_CODE + 4 * l, 64);
    rd_expect(ADDR_EST_STATUS, 0, 32'hF);
  endtask

  virtual task body();
    int repeats = 4;
    void'($value$plusargs("REPEATS=%d", repeats));
    env.fe.set_silence(0);
    env.fe.set_silence(1);
    env.fe.noise_rms = 0.0;
    env.traffic.sync_period = 0;
    hw_reset();
    first_case();

    tone_inputs(1500.0);
    env.fe.noise_rms = 1.0;
    for (int i = 0; i < repeats; i++) begin
      move_case(HELD_BY_SYNC, rng.range(1, 5));
      move_case(placement_e'(rng.range(0, 2)), rng.range(1, 5));
    end

    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ACQ_PASSES, 15);
    est_ref_write(0);
    automatic_case(rng.range(1, 5));
    switch_mode_now(1);
    automatic_case(rng.range(1, 5));
    read_plane_status();
  endtask
endclass

// 2. GENERATION ALIASING
// Eight EST_CTRL writes, each changing EST_REF (1 to 7 and back to 0), bring a 3-bit generation back
// to its value. Placed between the last slot of a window that completes a pass and its read point,
// nothing of the window runs, and between the read point and the request, the event is dropped.
// With +KEEP_PASS the pass of the stale window is left to repeat instead of being cut by a
// calibration reset.
class tic_test_hazard_generation extends tic_hazard_test;
  bit keep_pass;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("hazard_generation", vif, seed);
    watchdog_cycles = 3000000;
    keep_pass = $test$plusargs("KEEP_PASS");
  endfunction

  task reference_burst(string tag);
    for (int channel = 1; channel <= 8; channel++) est_ref_write(channel % 8);
    note($sformatf("%s: eight EST_REF changes up to edge %0d", tag, last_apb_slot()));
  endtask

  task read_lanes(int base, output int value[LANES]);
    bit [31:0] data;
    for (int l = 0; l < LANES; l++) begin
      rd(base + 4 * l, data);
      value[l] = int'($signed(data));
    end
  endtask

  task no_event_after(longint k, string tag);
    wait_slot(k + MOVE_PREP + 12);
    model_sync();
    check(!sb.model.event_busy && strobes_after(slot_edge(k)) == 0, $sformatf(
          "%s: no event and no strobe after edge %0d", tag, k));
  endtask

  // Window collecting a pass that its end will complete, found early enough for the burst
  task find_completing(output longint last);
    last = -1;
    for (int i = 0; i < 4000 && last < 0; i++) begin
      int m;
      wait_slots(8);
      model_sync();
      m = sb.model.mode;
      if (sb.model.seq[m][0].state != SEQ_ACQUIRE || sb.model.seq[m][0].phase != PHASE_COLLECT)
        continue;
      if (sb.model.event_busy || sb.model.cal_pending || sb.model.switch_pending) continue;
      if (sb.model.window.first + 48 > slot_now() || slot_now() + 40 > sb.model.window.last)
        continue;
      last = sb.model.window.last;
    end
    check(last >= 0, "a window that completes a pass is found");
  endtask

  task before_read_point();
    longint last;
    int count_before[2];
    int count_after[2];
    int estimate_before[LANES];
    int estimate_after[LANES];
    int m = sb.model.mode;
    string tag = $sformatf("mode %0d, before the read point", m);
    find_completing(last);
    if (last < 0) return;
    wr(ADDR_ERR, 32'h3F);
    flags.clear();
    check_loop_count(tag, count_before);
    wait_slot(last + 1);
    reference_burst(tag);
    check(last_apb_slot() + 1 < last + DECIDE_EDGE, $sformatf(
          "%s: burst ends before the read point", tag));
    wait_slot(last + DECIDE_EDGE + 2);
    model_sync();
    // The previous window's event sets ACQ_EST as late as edge E + CAL_EVENT of that window, which in
    // the large build is the last slot of this one, so the estimates are taken after the read point.
    read_lanes(BASE_ACQ_EST, estimate_before);
    check(sb.model.last_decision.last == last && sb.model.last_decision.passed[0] &&
              !sb.model.last_decision.solved[0] && !sb.model.last_decision.loops_ran[0] &&
              sb.model.seq[m][0].phase == PHASE_CLEAR, $sformatf(
          "%s: window %0d passes, neither loops nor solver run, and the pass repeats", tag, last));
    check_loop_count(tag, count_after);
    check(count_after[0] == count_before[0], $sformatf(
          "%s: OG_COUNT %0d unchanged by the stale window (%0d)", tag, count_after[0],
          count_before[0]));

    if (keep_pass) begin
      repeated_pass(last, tag);
      return;
    end

    // Restart the sequence before the next window ends
    wr(ADDR_CTRL, 32'h2);
    no_event_after(last + EVENT_EDGE, tag);
    read_lanes(BASE_ACQ_EST, estimate_after);
    foreach (estimate_after[l])
      check(estimate_after[l] == estimate_before[l], $sformatf(
            "%s: ACQ_EST[%0d] %0d unchanged (%0d)", tag, l, estimate_after[l], estimate_before[l]));
    rd_expect(ADDR_ERR, 0, 32'h1 << ERR_AUTO_DROPPED);
  endtask

  // The clear of the repeat binds to the window after the next one. The next window qualifies on
  // the old full block, so it must not be solved, and the pass solved after it starts no earlier
  // than the cleared window.
  task repeated_pass(longint last, string tag);
    tic_window w;
    longint next_last = sb.model.window.last;
    longint cleared = next_last + 1;
    int estimate[LANES];
    check(sb.model.window.first == last + 1, $sformatf(
          "%s: window %0d..%0d follows the stale one", tag, sb.model.window.first, next_last));
    wait_slot(next_last + 8);
    model_sync();
    check(sb.model.com_count[0] >= (64'sd1 <<< sb.model.window.cfg.block_log2), $sformatf(
          "%s: committed count %0d still holds the old block", tag, sb.model.com_count[0]));
    wait_slot(next_last + DECIDE_EDGE + 2);
    model_sync();
    w = sb.model.last_decision;
    check(w.last == next_last && w.passed[0] && !(w.solved[0] || w.solved[1]), $sformatf(
          "%s: window %0d qualifies and is not solved", tag, next_last));
    rd_expect(ADDR_ERR, 0, 32'h1 << ERR_AUTO_DROPPED);

    w = null;
    for (int i = 0; i < 8 && w == null; i++) begin
      wait_decisions(1);
      if (sb.model.last_decision.solved[0] || sb.model.last_decision.solved[1])
        w = sb.model.last_decision;
    end
    check(w != null && w.first >= cleared, $sformatf(
          "%s: the repeated pass is solved on a window from slot %0d on", tag, cleared));
    if (w == null) return;
    wait_slot(w.last + EVENT_EDGE + 4);
    read_lanes(BASE_ACQ_EST, estimate);
    for (int l = 0; l < LANES; l++)
      if (w.solved[l/channels()])
        check(estimate[l] == int'(w.solve_estimate[l]), $sformatf(
              "%s: ACQ_EST[%0d] %0d shows the repeated pass (%0d)",
              tag,
              l,
              estimate[l],
              w.solve_estimate[l]
              ));
    note($sformatf("%s: pass repeated, solved on window %0d..%0d", tag, w.first, w.last));
  endtask

  task before_request();
    tic_window w;
    longint k;
    int codes_before[LANES];
    int codes_after[LANES];
    int estimate[LANES];
    bit [31:0] status;
    int m = sb.model.mode;
    string tag = $sformatf("mode %0d, before the request", m);
    wait_solved(w);
    if (w == null) return;
    k = w.last + EVENT_EDGE;
    wr(ADDR_ERR, 32'h3F);
    flags.clear();
    reference_burst(tag);
    check(last_apb_slot() <= k - 2, $sformatf("%s: burst ends by edge k - 2", tag));
    read_lanes(BASE_TRIM_CODE, codes_before);
    read_at(ADDR_STATUS, k + 2 > slot_now() + 6 ? k + 2 : slot_now() + 6, status);
    check(!status[4], $sformatf("%s: STATUS %08h, TRIM_BUSY clear after the request", tag, status));
    rd_expect(ADDR_ERR, 32'h1 << ERR_AUTO_DROPPED, 32'h1 << ERR_AUTO_DROPPED);
    no_event_after(k, tag);
    read_lanes(BASE_TRIM_CODE, codes_after);
    read_lanes(BASE_ACQ_EST, estimate);
    for (int l = 0; l < LANES; l++) begin
      check(codes_after[l] == codes_before[l], $sformatf(
            "%s: TRIM_CODE[%0d] %0d unchanged", tag, l, codes_after[l]));
      if (w.solved[l/channels()])
        check(estimate[l] == int'(w.solve_estimate[l]), $sformatf(
              "%s: ACQ_EST[%0d] %0d shows the pass (%0d)", tag, l, estimate[l],
              w.solve_estimate[l]));
    end
  endtask

  virtual task body();
    plane_setup(15);
    set_settle(rng.range(1, 5));
    before_read_point();
    before_request();
    before_read_point();
    switch_mode_now(1);
    before_request();
    before_read_point();
    read_plane_status();
  endtask
endclass

// 3. LATE TRACKER ACROSS A FULL GENERATION CYCLE
// At a tracker gain of 2^-8 the run of a window takes the window kept by the previous run. 512
// EST_CTRL writes that alternate EST_REF and return it to its value bring a 9-bit generation back
// to where it was, yet the window before the writes is not taken, and neither is the window that
// holds them.
class tic_test_hazard_track_late extends tic_hazard_test;
  localparam int LongWindow = 11;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("hazard_track_late", vif, seed);
    watchdog_cycles = 4000000;
  endfunction

  // Next decision of a long window on which group 0's tracker ran
  task next_track_run(output tic_window w);
    w = null;
    for (int i = 0; i < 200 && w == null; i++) begin
      wait_decisions(1);
      if (sb.model.last_decision.cfg.window_log2 == LongWindow &&
          sb.model.last_decision.tracker_ran[0])
        w = sb.model.last_decision;
    end
    check(w != null, "the tracker runs on a long window");
  endtask

  task read_skews(output int value[LANES]);
    bit [31:0] data;
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_SKEW + 4 * l, data);
      value[l] = int'($signed(data));
    end
  endtask

  task round();
    tic_window taken;
    tic_window skipped;
    tic_window resumed;
    tic_window after;
    int skew_before[LANES];
    int skew_after[LANES];
    int gen_before;
    longint changes_before;
    wide_t largest;
    longint burst_end;
    int m = sb.model.mode;
    string tag = $sformatf("mode %0d", m);

    // a late run that takes the window before it
    do next_track_run(taken); while (taken != null && !taken.tracker_took[0]);
    if (taken == null) return;
    check(sb.model.seq[m][0].track_settled, $sformatf("%s: the tracker runs at s = 8", tag));
    wait_slot(taken.last + EVENT_EDGE + 2);
    read_skews(skew_before);
    model_sync();
    largest = 0;
    foreach (sb.model.track_kept[0][l]) begin
      wide_t y = sb.model.track_kept[0][l];
      if (y < 0) y = -y;
      if (y > largest) largest = y;
    end
    note($sformatf("%s: window %0d taken at s = 8, window %0d kept with abs(y) up to %0d", tag,
                   taken.last - (longint'(1) << LongWindow), taken.last, largest));
    gen_before = sb.model.gen;
    changes_before = sb.model.gen_changes;
    for (int i = 0; i < 512; i++) est_ref_write((i + 1) % 2);
    burst_end = last_apb_slot();
    wait_slots(2);
    model_sync();
    check(burst_end + 4 < taken.last + (longint'(1) << LongWindow), $sformatf(
          "%s: 512 writes end on slot %0d inside the next window", tag, burst_end));
    check(sb.model.gen == gen_before && sb.model.gen_changes == changes_before + 512, $sformatf(
          "%s: 512 generation advances return the generation to %0d", tag, gen_before));

    next_track_run(skipped);
    if (skipped == null) return;
    check(skipped.first == taken.last + 1 && !skipped.tracker_took[0], $sformatf(
          "%s: window %0d is measured but the one before it is not taken", tag, skipped.last));
    wait_slot(skipped.last + EVENT_EDGE + 2);
    read_skews(skew_after);
    foreach (skew_after[l])
      check(skew_after[l] == skew_before[l], $sformatf(
            "%s: SKEW[%0d] %0d unchanged across the run (%0d)", tag, l, skew_after[l],
            skew_before[l]));

    note($sformatf("%s: 512 advances up to slot %0d, window %0d measured and the kept one dropped",
                   tag, burst_end, skipped.last));

    // The advances also came after the read point before the skipped window's run, so the next
    // run does not take that window either
    next_track_run(resumed);
    if (resumed == null) return;
    check(resumed.first == skipped.last + 1 && !resumed.tracker_took[0], $sformatf(
          "%s: the next run does not take window %0d", tag, skipped.last));
    next_track_run(after);
    if (after == null) return;
    check(after.first == resumed.last + 1 && after.tracker_took[0], $sformatf(
          "%s: the run after it takes window %0d", tag, resumed.last));
  endtask

  virtual task body();
    plane_setup(1);
    wr(ADDR_TRACK_GAIN, {19'b0, 5'd8, 3'b0, 5'd8});
    wr(ADDR_TRIM_THRESHOLD, 32'(SKEW_LIMIT));
    for (int i = 0; i < 200 && sb.model.seq[sb.model.mode][0].state != SEQ_TRACK; i++)
      wait_decisions(1);
    check(sb.model.seq[sb.model.mode][0].state == SEQ_TRACK, "group 0 reaches TRACK");
    wr(ADDR_EST_WINDOW, LongWindow);
    round();
    read_working_set_all();
    read_plane_status();
  endtask
endclass

// 4. EPOCH ALIASING
// Calibration resets back to back from the read point of a window whose loops ran up to its last
// write-back, at S = 1 so that each reset lands before the next request. Every write-back is stale
// and must be dropped, and the working set stays cleared. The start of the resets steps from round
// to round, so that the count meets the write-backs at different phases.
class tic_test_hazard_epoch extends tic_hazard_test;
  localparam longint AliasPeriod = 16;  // period of a 4-bit epoch
  localparam int Rounds = 8;

  longint epoch_seen[longint];
  longint total_advances;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("hazard_epoch", vif, seed);
    watchdog_cycles = 2000000;
    total_advances  = 0;
  endfunction

  // Epoch after every slot up to slot last, as the model holds it after that slot's edge
  task watch_epoch(longint last);
    longint stop = slot_edge(last);
    epoch_seen.delete();
    while (sb.last_edge < stop) begin
      @(negedge vif.clk);
      epoch_seen[sb.last_edge-sb.model.slot0_edge] = sb.model.epoch;
    end
  endtask

  // Read point of the next window on which group 0's loops ran, and the tracker too if asked
  task next_read_point(bit with_tracker, output tic_window w);
    w = null;
    for (int i = 0; i < 300 && w == null; i++) begin
      longint last;
      model_sync();
      last = sb.model.window.last;
      wait_slot(last + DECIDE_EDGE);
      model_sync();
      if (sb.model.last_decision == null || sb.model.last_decision.last != last) continue;
      if (!sb.model.last_decision.loops_ran[0]) continue;
      if (with_tracker && !sb.model.last_decision.tracker_ran[0]) continue;
      if (sb.model.cal_pending || sb.model.apply_pending || sb.model.switch_pending) continue;
      w = sb.model.last_decision;
    end
    check(w != null, $sformatf("loops%s run on a window", with_tracker ? " and tracker" : ""));
  endtask

  // Each request goes out once the previous reset is taken
  task reset_burst(longint stop, output int resets);
    resets = 0;
    forever begin
      model_sync();
      if (slot_now() + 4 > stop) break;
      if (sb.model.cal_pending) begin
        @(vif.drv_cb);
        continue;
      end
      wr(ADDR_CTRL, 32'h2);
      resets++;
    end
  endtask

  task check_cleared(string tag);
    bit [31:0] data;
    int m = sb.model.mode;
    int bases[4] = '{BASE_OFFSET, BASE_GAIN, BASE_SKEW, BASE_ESQ};
    string names[4] = '{"OFFSET", "GAIN", "SKEW", "ESQ"};
    freeze(1);
    for (int l = 0; l < LANES; l++)
      foreach (bases[f]) begin
        int want;
        rd(bases[f] + 4 * l, data);
        case (f)
          0: want = sb.model.work[m].offset[l];
          1: want = sb.model.work[m].gain[l];
          2: want = sb.model.work[m].skew[l];
          default: want = sb.model.work[m].esq[l];
        endcase
        check(want == 0 && int'(data) == want, $sformatf(
              "%s: %s[%0d] reads %0d, the model holds %0d of the cleared set",
              tag,
              names[f],
              l,
              int'(data),
              want
              ));
      end
    freeze(0);
  endtask

  task round(int delay, bit with_tracker);
    tic_window w;
    write_back_t writes[$];
    longint last_write;
    longint advances;
    int resets;
    int dropped_before;
    int m = sb.model.mode;
    string tag = $sformatf("mode %0d, start E + %0d", m, DECIDE_EDGE + longint'(delay));

    // window and its write-backs
    if (with_tracker) begin
      for (int i = 0; i < 300 && sb.model.seq[m][0].state != SEQ_TRACK; i++) wait_decisions(1);
      check(sb.model.seq[m][0].state == SEQ_TRACK, $sformatf("%s: group 0 reaches TRACK", tag));
    end
    next_read_point(with_tracker, w);
    if (w == null) return;
    foreach (sb.model.write_backs[i])
      if (sb.model.write_backs[i].epoch == w.read_epoch &&
          sb.model.write_backs[i].edge_count > w.last + DECIDE_EDGE &&
          sb.model.write_backs[i].edge_count < w.last + EVENT_EDGE)
        writes.push_back(sb.model.write_backs[i]);
    check(writes.size() > 0, $sformatf("%s: window %0d has write-backs", tag, w.last));
    if (writes.size() == 0) return;
    last_write = writes[0].edge_count;
    foreach (writes[i]) if (writes[i].edge_count > last_write) last_write = writes[i].edge_count;
    dropped_before = sb.model.dropped_writes;

    // resets across the schedule
    fork
      watch_epoch(w.last + EVENT_EDGE);
    join_none
    wait_slots(delay);
    reset_burst(last_write, resets);
    wait_slot(w.last + EVENT_EDGE + 2);
    model_sync();

    advances = epoch_seen.exists(last_write - 1) ? epoch_seen[last_write-1] - w.read_epoch : 0;
    total_advances += advances;
    note($sformatf(
         "%s: window %0d, %0d calibration resets, %0d epoch advances before the last of %0d write-backs at E + %0d",
         tag,
         w.last,
         resets,
         advances,
         writes.size(),
         last_write - w.last
         ));
    check(advances >= AliasPeriod, $sformatf(
          "%s: %0d epoch advances before the last write-back, at least 16 needed", tag, advances));
    check(sb.model.dropped_writes - dropped_before == writes.size(), $sformatf(
          "%s: the model drops all %0d write-backs of the window (%0d)",
          tag,
          writes.size(),
          sb.model.dropped_writes - dropped_before
          ));

    // cleared working set
    for (int i = 0; i < 400 && (sb.model.cal_pending || sb.model.event_busy); i++) begin
      @(vif.drv_cb);
      model_sync();
    end
    check_cleared(tag);
  endtask

  virtual task body();
    env.fe.randomize_mismatch(0.02, 0.02, 16.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    set_settle(1);
    wr(ADDR_EST_WINDOW, 8);
    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ACQ_PASSES, 1);
    est_ref_write(0);

    for (int mode = 0; mode < 2; mode++) begin
      if (mode != 0) switch_mode_now(1);
      for (int i = 0; i < Rounds; i++) round(2 * i, 0);
      round(rng.range(0, 2 * Rounds - 1), 1);
    end
    read_plane_status();
    note($sformatf("%0d epoch advances before the last write-backs in all", total_advances));
  endtask
endclass

// FACTORY
function automatic tic_test hazards_test_for(string name, virtual tic_tb_if vif,
                                             longint unsigned seed);
  case (name)
    "hazard_cal_landing": begin
      tic_test_hazard_cal_landing t = new(vif, seed);
      return t;
    end
    "hazard_generation": begin
      tic_test_hazard_generation t = new(vif, seed);
      return t;
    end
    "hazard_track_late": begin
      tic_test_hazard_track_late t = new(vif, seed);
      return t;
    end
    "hazard_epoch": begin
      tic_test_hazard_epoch t = new(vif, seed);
      return t;
    end
    default: return null;
  endcase
endfunction
