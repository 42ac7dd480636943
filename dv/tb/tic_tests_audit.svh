// CALIBRATION PLANE EDGE CASES

class tic_audit_test extends tic_cal_test;
  function new(string test_name, virtual tic_tb_if vif, longint unsigned seed);
    super.new(test_name, vif, seed);
    watchdog_cycles = 400000;
  endfunction

  function int count_of(bit [31:0] data, int g);
    return int'(data[16*g+:16]);
  endfunction

  task read_at(int addr, longint e, output bit [31:0] data);
    rd_at(addr, slot_edge(e), data);
  endtask

  // A decision of the window ending on slot last is seen from edge last + 49 on, so two reads of
  // QUAL_COUNT either side of it differ by one on a qualified window
  task expect_decision(longint last, bit decided, string tag);
    bit [31:0] earlier;
    bit [31:0] later;
    read_at(ADDR_QUAL_COUNT, last + DECIDE_EDGE - 4, earlier);
    read_at(ADDR_QUAL_COUNT, last + DECIDE_EDGE + 5, later);
    check(count_of(later, 0) == count_of(earlier, 0) + (decided ? 1 : 0), $sformatf(
          "%s: QUAL_COUNT %0d at E + 44 and %0d at E + 53 for E = %0d, %0s decision expected",
          tag,
          count_of(
              earlier, 0
          ),
          count_of(
              later, 0
          ),
          last,
          decided ? "a qualified" : "no"
          ));
  endtask

  // First slot of the next window, with time left to write at its edge S + 16
  task next_window_start(output longint first);
    model_sync();
    first = sb.model.window.last + 1;
    if (slot_edge(first + 16) - edge_now() < 12)
      first += longint'(1) << sb.model.window.cfg.window_log2;
  endtask

  // Last decision of the running mode that completed a pass with nothing waiting, early enough
  // that a request can still be placed between its read point and its event
  task wait_solved(output tic_window found);
    found = null;
    for (int i = 0; i < 80 && found == null; i++) begin
      tic_window w;
      wait_decisions(1);
      w = sb.model.last_decision;
      if (w.mode != sb.model.mode || !(w.solved[0] || w.solved[1])) continue;
      if (sb.model.event_busy || sb.model.cal_pending || sb.model.switch_pending) continue;
      if (slot_now() + 40 > w.last + EVENT_EDGE) continue;
      found = w;
    end
    check(found != null, "an acquisition pass is solved within 80 windows");
  endtask

  function int strobes_after(longint e);
    int count = 0;
    foreach (flags.strobe_edges[i]) if (flags.strobe_edges[i] > e) count++;
    return count;
  endfunction
endclass

// 1. WINDOW REGISTERS AND DECISION EDGE
// A window takes the calibration registers as they stand after edge S + 16 of its first slot, and
// its decision is read from edge E + 49 on. The window length and the power floor are changed at
// exactly S + 16 and S + 17.
class tic_test_audit_windows extends tic_audit_test;
  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("audit_windows", vif, seed);
  endfunction

  task decision_timing();
    longint last;
    bit [31:0] data;
    bit [31:0] later;
    model_sync();
    last = sb.model.window.last;
    if (slot_edge(last + DECIDE_EDGE) - edge_now() < 12) last += 256;
    read_at(ADDR_QUAL_COUNT, last + DECIDE_EDGE, data);
    read_at(ADDR_QUAL_COUNT, last + DECIDE_EDGE + 6, later);
    check(count_of(later, 0) == count_of(data, 0) + 1, $sformatf(
          "QUAL_COUNT %0d read at E + 48 still before the decision, %0d after it",
          count_of(
              data, 0
          ),
          count_of(
              later, 0
          )
          ));
    last += 256;
    read_at(ADDR_QUAL_COUNT, last + DECIDE_EDGE - 6, data);
    read_at(ADDR_QUAL_COUNT, last + DECIDE_EDGE + 1, later);
    check(count_of(later, 0) == count_of(data, 0) + 1, $sformatf(
          "QUAL_COUNT %0d before and %0d in a read at E + 49", count_of(data, 0), count_of(later, 0)
          ));
  endtask

  // EST_WINDOW 9 written at S + 16 makes window S 512 slots long. EST_WINDOW 8 written at S' + 17
  // of the next window leaves that one at 512 too, and the one after it is 256 again.
  task window_length();
    longint first;
    longint second;
    next_window_start(first);
    wr_at(ADDR_EST_WINDOW, 9, slot_edge(first + 16));
    expect_decision(first + 255, 0, "window written at S + 16, slot S + 255");
    second = first + 512;
    wr_at(ADDR_EST_WINDOW, 8, slot_edge(second + 17));
    expect_decision(first + 511, 1, "window written at S + 16, slot S + 511");
    expect_decision(second + 255, 0, "window written at S' + 17, slot S' + 255");
    expect_decision(second + 511, 1, "window written at S' + 17, slot S' + 511");
    expect_decision(second + 767, 1, "window after it, 256 slots");
  endtask

  // The power floor at its largest fails every window that starts to use it
  task power_floor();
    longint first;
    longint second;
    bit [31:0] data;
    next_window_start(first);
    second = first + 256;
    wr_at(ADDR_QUAL_POWER, 32'hFFFF_FFFF, slot_edge(first + 16));
    wr_at(ADDR_QUAL_POWER, 1024, slot_edge(second + 17));
    read_at(ADDR_QUAL_STATUS, first + 255 + DECIDE_EDGE, data);
    check(data[7] && data[6:0] == 0, $sformatf(
          "a read at E + 48 still shows the previous decision (QUAL_STATUS %04h)", data[15:0]));
    read_at(ADDR_QUAL_STATUS, first + 255 + DECIDE_EDGE + 5, data);
    check(!data[7] && data[6:0] == 7'b0001000, $sformatf(
          "floor written at S + 16 fails window S on power alone (QUAL_STATUS %04h)", data[15:0]));
    read_at(ADDR_QUAL_STATUS, second + 255 + DECIDE_EDGE + 5, data);
    check(!data[7] && data[6:0] == 7'b0001000, $sformatf(
          "floor restored at S' + 17 still fails window S' (QUAL_STATUS %04h)", data[15:0]));
    read_at(ADDR_QUAL_STATUS, second + 511 + DECIDE_EDGE + 5, data);
    check(data[7] && data[6:0] == 0, $sformatf(
          "the window after S' qualifies again (QUAL_STATUS %04h)", data[15:0]));
    rd(ADDR_IRQ_STATUS, data);
    check(data[IRQ_BIT_QUAL_LOSS0], "QUAL_LOSS0 set by the first failed window");
  endtask

  // With missing frames in the window, the ungated sums still run over every slot, an invalid
  // slot counting as z = 0. V(c) of the snapshot is recomputed from the stream.
  task variance_with_gaps();
    tic_tap_probe probe = new();
    tic_window w;
    longint first;
    longint window_slots = 256;
    int gaps = 0;
    int wrong = 0;
    bit [31:0] word[3];
    env.mon.add_listener(probe);
    env.traffic.gap_chance = 0.03;
    env.traffic.gap_max = 3;
    next_window_start(first);
    first += window_slots;
    probe.arm(sb.model.slot0_edge, first, first + window_slots - 1);
    wait_window_after(first - 1);
    w = sb.model.last_decision;
    check(w.first == first, $sformatf("window of slot %0d decided", first));
    wr(ADDR_SNAPSHOT, 1);
    check(slot_now() < first + 2 * window_slots - 1 + DECIDE_EDGE, "snapshot of that decision");
    env.traffic.gap_chance = 0.0;
    for (longint n = first; n < first + window_slots; n++) if (!probe.valid[n]) gaps++;
    for (int l = 0; l < LANES; l++) begin
      longint sum = 0;
      longint square = 0;
      longint variance;
      longint seen;
      for (longint n = first; n < first + window_slots; n++) begin
        longint z = longint'(probe.z(n, l));
        sum += z;
        square += z * z;
      end
      variance = (window_slots * square - sum * sum) >>> 16;
      for (int i = 0; i < 3; i++) rd(BASE_SNAP + 'h200 * 5 + 16 * l + 4 * i, word[i]);
      seen = (longint'(word[2]) << 32) | (longint'(word[1]) << 16) | longint'(word[0]);
      if (seen != variance) begin
        wrong++;
        $display("[CHECK] lane %0d: V(c) %0d, the stream gives %0d", l, seen, variance);
      end
    end
    note($sformatf("window %0d..%0d with %0d invalid slots", first, first + window_slots - 1, gaps
         ));
    check(gaps > 0, "the window holds missing frames");
    check(wrong == 0, $sformatf("V(c) of every lane over all 256 slots (%0d differ)", wrong));
    peek(ADDR_QUAL_STATUS);
  endtask

  virtual task body();
    quiet_mismatch(0.01, 0.0);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    wr(ADDR_ACQ_SETTLED, 255);
    set_est(1, 8);
    wait_decisions(3);
    variance_with_gaps();
    wait_decisions(2);
    decision_timing();
    window_length();
    power_floor();
    switch_mode_now(1);
    wait_decisions(3);
    decision_timing();
    window_length();
    read_plane_status();
  endtask
endclass

// 2. QUALIFICATION LOSS INTERRUPTS
// QUAL_LOSS is set only on a failed window whose previous decision since the last restart passed.
// A clear on the edge that sets the bit loses to the set, and a restart forgets the previous
// decision. In single-input mode the status of group 1 keeps its last value.
class tic_test_audit_qual_irq extends tic_audit_test;
  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("audit_qual_irq", vif, seed);
  endfunction

  // Silence group 0 a few slots before a window boundary, so that window is silent throughout
  // and the one before it keeps the tone. Returns the last slot of the silent window.
  task silence_from(longint first, output longint silent_last);
    silent_last = first + 255;
    check(slot_now() < first - 8, $sformatf("silence placed ahead of slot %0d", first));
    wait_slot(first - 4);
    env.fe.set_silence(0);
  endtask

  task restore_tone();
    env.fe.set_silence(0);
    env.fe.add_tone(0, 1500.0, 0.0731, 0.4);
  endtask

  task irq_pin(bit want, string tag);
    wait_slots(2);
    check(env.mon.last.irq === want, $sformatf("%s: irq_o %0b", tag, want));
  endtask

  // Pass to fail sets the bit, fail to fail does not, and a W1C on the setting edge loses
  task loss_and_rearm();
    longint silent_last;
    bit [31:0] data;
    wr(ADDR_IRQ_STATUS, 32'hFF);
    wr(ADDR_IRQ_ENABLE, 32'(1 << IRQ_BIT_QUAL_LOSS0));
    irq_pin(0, "no source before the silence");
    model_sync();
    silence_from(sb.model.window.last + 257, silent_last);
    wait_slot(silent_last + DECIDE_EDGE + 4);
    rd(ADDR_QUAL_STATUS, data);
    check(!data[7] && data[3], $sformatf("silent window fails the power floor (%04h)", data[15:0]));
    rd(ADDR_IRQ_STATUS, data);
    check(data[IRQ_BIT_QUAL_LOSS0], "QUAL_LOSS0 set when qualification is lost");
    irq_pin(1, "QUAL_LOSS0 enabled");

    // fail after fail
    wr(ADDR_IRQ_STATUS, 32'(1 << IRQ_BIT_QUAL_LOSS0));
    irq_pin(0, "QUAL_LOSS0 cleared");
    read_at(ADDR_IRQ_STATUS, silent_last + 512 + DECIDE_EDGE + 4, data);
    check(!data[IRQ_BIT_QUAL_LOSS0], $sformatf(
          "two more failed windows leave QUAL_LOSS0 clear (%02h)", data[7:0]));

    // qualified again, then lost with a W1C on the setting edge
    restore_tone();
    model_sync();
    silence_from(sb.model.window.last + 513, silent_last);
    read_at(ADDR_QUAL_STATUS, silent_last - 256 + DECIDE_EDGE + 4, data);
    check(data[7], $sformatf("the window before the silent one qualifies (%04h)", data[15:0]));
    wr_at(ADDR_IRQ_STATUS, 32'(1 << IRQ_BIT_QUAL_LOSS0), slot_edge(silent_last + DECIDE_EDGE));
    rd(ADDR_IRQ_STATUS, data);
    check(data[IRQ_BIT_QUAL_LOSS0], $sformatf(
          "QUAL_LOSS0 set at E + 48 survives a W1C completing at the same edge (%02h)", data[7:0]));
    irq_pin(1, "QUAL_LOSS0 set again");
    wr(ADDR_IRQ_STATUS, 32'(1 << IRQ_BIT_QUAL_LOSS0));
    rd(ADDR_IRQ_STATUS, data);
    check(!data[IRQ_BIT_QUAL_LOSS0], "QUAL_LOSS0 cleared by a later W1C");
    restore_tone();
  endtask

  // A calibration reset forgets the previous decision, so the first failed window after it
  // raises nothing, and it clears QUAL_COUNT
  task restart_forgets();
    longint taken;
    bit [31:0] data;
    wait_decisions(3);
    rd(ADDR_QUAL_STATUS, data);
    check(data[7], $sformatf("group 0 qualified before the restart (%04h)", data[15:0]));
    wr(ADDR_IRQ_STATUS, 32'hFF);
    model_sync();
    wait_slot(sb.model.window.first + 64);
    env.fe.set_silence(0);
    wait_slots(40);
    wr(ADDR_CTRL, 32'h2);
    model_sync();
    while (sb.model.cal_pending) begin
      wait_slots(1);
      model_sync();
    end
    taken = sb.model.strobe_slots[$];
    note($sformatf("calibration reset taken on slot %0d", taken));
    wr_at(ADDR_SNAPSHOT, 1, slot_edge(taken + ESTIMATOR_EDGE + 8));
    read_at(ADDR_QUAL_COUNT, taken + 255 + DECIDE_EDGE + 4, data);
    check(data == 0, $sformatf("QUAL_COUNT %08h cleared by the restart", data));
    snapshot_cleared();
    rd(ADDR_QUAL_STATUS, data);
    check(!data[7] && data[3], $sformatf(
          "window from the restart slot fails on power (%04h)", data[15:0]));
    rd(ADDR_IRQ_STATUS, data);
    check(!data[IRQ_BIT_QUAL_LOSS0], $sformatf(
          "no QUAL_LOSS0 for the first failure after a restart (%02h)", data[7:0]));
    restore_tone();
    wait_decisions(3);
  endtask

  // C, P and A of the snapshot taken after the restart are zero and marked invalid
  task snapshot_cleared();
    bit [31:0] data;
    int nonzero = 0;
    rd(ADDR_SNAPSHOT, data);
    check(data[2:1] == 0, $sformatf("SNAPSHOT %08h: committed state invalid after the restart", data
          ));
    for (int q = 0; q < 5; q++)
      for (int l = 0; l < LANES; l++)
        for (int w = 0; w < 3; w++) begin
          rd(BASE_SNAP + 'h200 * q + 16 * l + 4 * w, data);
          if (data != 0) nonzero++;
        end
    check(nonzero == 0, $sformatf(
          "snapshot after the restart holds no statistic (%0d nonzero words)", nonzero));
  endtask

  // Group 1 status decided in dual-input mode is kept through single-input windows
  task group1_kept();
    bit [31:0] dual_status;
    bit [31:0] data;
    switch_mode_now(1);
    env.fe.set_silence(1);
    env.fe.add_tone(1, 1400.0, 0.1377, 0.7);
    wait_decisions(3);
    rd(ADDR_QUAL_STATUS, dual_status);
    rd(ADDR_QUAL_COUNT, data);
    check(dual_status[15] && count_of(data, 1) > 0, $sformatf(
          "group 1 qualifies in dual-input mode (QUAL_STATUS %04h, QUAL_COUNT %08h)",
          dual_status[15:0],
          data
          ));
    env.fe.set_silence(1);
    wait_decisions(2);
    rd(ADDR_QUAL_STATUS, dual_status);
    check(!dual_status[15] && dual_status[11], $sformatf(
          "group 1 fails on silence (QUAL_STATUS %04h)", dual_status[15:0]));
    switch_mode_now(0);
    wait_decisions(3);
    rd(ADDR_QUAL_STATUS, data);
    check(data[15:8] == dual_status[15:8] && data[7], $sformatf(
          "single-input decisions keep the group 1 status %02h (QUAL_STATUS %04h)",
          dual_status[15:8],
          data[15:0]
          ));
    rd(ADDR_QUAL_COUNT, data);
    check(
        count_of(data, 1) == 0 && count_of(data, 0) > 0, $sformatf(
        "QUAL_COUNT %08h: group 1 cleared by the switch and not counted in single-input mode", data
        ));
  endtask

  virtual task body();
    quiet_mismatch(0.01, 0.0);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    wr(ADDR_ACQ_SETTLED, 255);
    set_est(1, 8);
    wait_decisions(3);
    loss_and_rearm();
    restart_forgets();
    group1_kept();
    wr(ADDR_IRQ_ENABLE, 0);
    read_plane_status();
  endtask
endclass

// 3. AUTOMATIC EVENTS AND WRITE-BACKS AROUND REQUESTS
// Freeze in the middle of a write-back schedule keeps only the write-backs stored up to its edge.
// An apply armed for a frame sync that does not come keeps every automatic event out. A rewrite
// of EST_CTRL that keeps EST_REF, and an offset-only apply, leave the generation as it is, so a
// solved pass still lands, while the apply's epoch drops the window's write-backs.
class tic_test_audit_events extends tic_audit_test;
  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("audit_events", vif, seed);
    watchdog_cycles = 600000;
  endfunction

  task freeze_mid_schedule();
    tic_window w = null;
    longint last;
    int split;
    int offset_before[LANES];
    int gain_before[LANES];
    int offset_after[LANES];
    int gain_after[LANES];
    int pending = 0;
    for (int i = 0; i < 20 && w == null; i++) begin
      wait_decisions(1);
      if (sb.model.last_decision.loops_ran[0] &&
          slot_now() + 40 < sb.model.last_decision.last + WRITE_EDGE)
        w = sb.model.last_decision;
    end
    check(w != null, "loops run on a window with time left before its write-backs");
    if (w == null) return;
    last = w.last;
    model_sync();
    check(slot_now() < last + WRITE_EDGE, "working set taken before the first write-back");
    for (int l = 0; l < LANES; l++) begin
      offset_before[l] = sb.model.work[sb.model.mode].offset[l];
      gain_before[l]   = sb.model.work[sb.model.mode].gain[l];
    end
    split = rng.range(1, LANES - 2);
    foreach (sb.model.write_backs[i])
      if (sb.model.write_backs[i].field == 0 && sb.model.write_backs[i].lane > split &&
        sb.model.write_backs[i].value != offset_before[sb.model.write_backs[i].lane])
        pending++;
    wr_at(ADDR_CTRL, 32'h1, slot_edge(last + WRITE_EDGE + longint'(split)));
    wait_slot(last + EVENT_EDGE + 4);
    read_offsets_gains(offset_after, gain_after);
    note($sformatf(
         "freeze at E + %0d: %0d offset write-backs after it would have moved a lane",
         WRITE_EDGE + longint'(split),
         pending
         ));
    check(pending > 0, "the dropped write-backs would have changed the working set");
    for (int l = split + 1; l < LANES; l++)
      check(offset_after[l] == offset_before[l], $sformatf(
            "OFFSET[%0d] %0d kept, its write-back came after freeze (%0d before)",
            l,
            offset_after[l],
            offset_before[l]
            ));
    foreach (gain_after[l])
      check(gain_after[l] == gain_before[l], $sformatf(
            "GAIN[%0d] %0d kept, every gain write-back came after freeze (%0d before)",
            l,
            gain_after[l],
            gain_before[l]
            ));
    freeze(0);
  endtask

  // An apply waiting for a frame sync drops every automatic event until the sync takes it
  task apply_at_sync_blocks();
    tic_window w;
    longint sync_slot;
    bit [31:0] data;
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_OFFSET + 4 * l, data);
      wr(BASE_OFFSET_STAGE + 4 * l, data);
    end
    wr(ADDR_APPLY, 32'h101);
    rd(ADDR_STATUS, data);
    check(data[2], $sformatf("STATUS %08h: apply pending without a frame sync", data));
    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ERR, 32'h3F);
    flags.clear();
    wait_solved(w);
    if (w == null) return;
    wait_slot(w.last + EVENT_EDGE + 4);
    rd(ADDR_ERR, data);
    check(data[ERR_AUTO_DROPPED], $sformatf(
          "solved pass dropped while an apply is pending (ERR %02h)", data[5:0]));
    rd(ADDR_EST_STATUS, data);
    check(data[1:0] == 2'd1 && data[7:4] == 0, $sformatf(
          "EST_STATUS %08h: still in ACQUIRE with no pass done", data));
    wait_slot(w.last + EVENT_EDGE + 4 + longint'(LANES) + 16);
    check(flags.strobe_edges.size() == 0, $sformatf(
          "no trim strobe while the apply waits (%0d seen)", flags.strobe_edges.size()));
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_TRIM_CODE + 4 * l, data);
      check(data == 64, $sformatf("TRIM_CODE[%0d] %0d still at reset", l, data));
    end
    sync_in(30, sync_slot);
    wait_slot(sync_slot + 3);
    rd(ADDR_STATUS, data);
    check(!data[2], $sformatf("STATUS %08h: the apply was taken by the frame sync", data));
    model_sync();
    check(sb.model.commits[$].slot == sync_slot, $sformatf(
          "apply committed on sync slot %0d (model %0d)", sync_slot, sb.model.commits[$].slot));
  endtask

  // EST_CTRL rewritten unchanged and an offset-only apply, both between read point and event
  task same_generation();
    tic_window w;
    longint request;
    int staged[LANES];
    int strobes;
    bit [31:0] data;
    bit [31:0] est_ctrl;
    rd(ADDR_EST_CTRL, est_ctrl);
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_OFFSET + 4 * l, data);
      staged[l] = int'(data);
      wr(BASE_OFFSET_STAGE + 4 * l, data);
    end
    wr(ADDR_ERR, 32'h3F);
    wait_solved(w);
    if (w == null) return;
    request = w.last + EVENT_EDGE;
    flags.clear();
    wr(ADDR_EST_CTRL, est_ctrl);
    wr(ADDR_APPLY, 32'h001);
    model_sync();
    check(slot_now() < w.last + WRITE_EDGE, "apply written before the first write-back");
    wait_slot(request + 4);
    rd(ADDR_ERR, data);
    check(!data[ERR_AUTO_DROPPED] && !data[ERR_APPLY_REFUSED], $sformatf(
          "the pass's event is accepted, EST_CTRL kept EST_REF and the apply had no SKEW (ERR %02h)",
          data[5:0]
          ));
    rd(ADDR_STATUS, data);
    check(data[4], $sformatf("STATUS %08h: the pass's trim event is busy", data));
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_OFFSET + 4 * l, data);
      check(int'(data) == staged[l], $sformatf(
            "OFFSET[%0d] %0d is the apply's %0d, the write-backs read before it are dropped",
            l,
            int'(data),
            staged[l]
            ));
    end
    wait_event_done(400);
    strobes = strobes_after(slot_edge(request));
    check(strobes == 1, $sformatf("the pass is strobed once (%0d strobes)", strobes));
    rd(ADDR_EST_STATUS, data);
    check(data[7:4] >= 1, $sformatf("EST_STATUS %08h: a pass is done", data));
    for (int l = 0; l < LANES; l++) peek(BASE_ACQ_EST + 4 * l);
  endtask

  // ENABLE cleared after the read point. The window's own ENABLE was set, so its event is still
  // accepted, and the windows that start after the write do nothing.
  task enable_cleared();
    tic_window w;
    longint request;
    int strobes;
    bit [31:0] data;
    bit [31:0] est_ctrl;
    bit [31:0] status_then;
    rd(ADDR_EST_CTRL, est_ctrl);
    wr(ADDR_ERR, 32'h3F);
    wait_solved(w);
    if (w == null) return;
    request = w.last + EVENT_EDGE;
    flags.clear();
    est_ctrl[24] = 1'b0;
    wr(ADDR_EST_CTRL, est_ctrl);
    check(last_apb_slot() > w.last + DECIDE_EDGE && last_apb_slot() < request - 4,
          "ENABLE cleared between the read point and the event");
    wait_slot(request + 4);
    rd(ADDR_ERR, data);
    check(!data[ERR_AUTO_DROPPED], $sformatf(
          "event of a window taken with ENABLE set is accepted (ERR %02h)", data[5:0]));
    wait_event_done(400);
    strobes = strobes_after(slot_edge(request));
    check(strobes == 1, $sformatf("the pass is strobed once (%0d strobes)", strobes));
    rd(ADDR_EST_STATUS, status_then);
    wait_decisions(4);
    rd(ADDR_EST_STATUS, data);
    check(data[11:0] == status_then[11:0], $sformatf(
          "EST_STATUS %08h: the sequence holds with ENABLE clear (%08h before)", data, status_then
          ));
    check(strobes_after(slot_edge(request)) == 1, "no further event with ENABLE clear");
  endtask

  virtual task body();
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    wr(ADDR_ACQ_SETTLED, 255);
    wr(ADDR_ACQ_PASSES, 15);
    set_est(1, 6, 7);
    wait_decisions(2);
    freeze_mid_schedule();
    apply_at_sync_blocks();
    same_generation();
    enable_cleared();
    read_working_set_all();
    read_plane_status();
  endtask
endclass

// 4. NOISE TERM ABOVE EVERY MSD
// With EST_SIGMA2 at its largest every v(c) clamps and B = 0, so a pass has no result. The clamps
// are counted, ACQ_EST stays as it was, no code moves and the pass repeats until the noise term
// is lowered.
class tic_test_audit_sigma2 extends tic_audit_test;
  int attempts;  // solver runs whose clamps have reached EST_STATUS
  int new_attempt;  // solver run of the window just decided, counted at its event
  int results;
  int clamps_then;  // clamps of the attempts with the largest noise term

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("audit_sigma2", vif, seed);
    watchdog_cycles = 600000;
  endfunction

  // Every pass attempt clamps all K channels while the window's EST_SIGMA2 is at its largest and
  // none once it is 0. EST_STATUS is read between a decision and its event, so it holds the
  // clamps of the attempts before the window just decided.
  task next_decision(bit largest);
    tic_window w;
    bit [31:0] data;
    attempts += new_attempt;
    wait_decisions(1);
    w = sb.model.last_decision;
    new_attempt = (w.solve_clamps[0] > 0 || w.solved[0]) ? 1 : 0;
    if (w.solved[0]) results++;
    check(slot_now() < w.last + EVENT_EDGE - 8, "EST_STATUS read before the window's event");
    rd(ADDR_EST_STATUS, data);
    check(int'(data[31:16]) == attempts * (largest ? channels() : 0) + (largest ? 0 : clamps_then),
          $sformatf(
          "EST_STATUS %08h: %0d clamps after %0d attempts, EST_SIGMA2 %0s",
          data,
          int'(data[31:16]),
          attempts,
          largest ? "largest" : "0"
          ));
    if (w.solved[0] && results == 1) estimate_edge(w.last);
  endtask

  // ACQ_EST of the first pass with a result is shown from edge E + CAL_EVENT on
  task estimate_edge(longint last);
    bit [31:0] data;
    read_at(BASE_ACQ_EST + 4, last + EVENT_EDGE, data);
    check(data == 0, $sformatf("ACQ_EST[1] %0d in a read at E + CAL_EVENT", int'($signed(data))));
    rd(BASE_ACQ_EST + 4, data);
    check(data != 0 && env.apb.last_edge > slot_edge(last + EVENT_EDGE), $sformatf(
          "ACQ_EST[1] %0d after edge E + CAL_EVENT", int'($signed(data))));
  endtask

  // The only pass lands on slot L = n + 1 + S after its strobe n, and ACQ_DONE is set at edge
  // L + 1, so a read completing at edge L + 1 does not show it yet
  task acq_done_edge();
    longint strobe;
    longint land;
    bit [31:0] data;
    model_sync();
    while (!sb.model.event_busy || !sb.model.event_strobed) begin
      @(vif.drv_cb);
      model_sync();
    end
    strobe = sb.model.event_strobe_slot;
    land   = strobe + 1 + longint'(sb.model.settle);
    read_at(ADDR_IRQ_STATUS, land + 1, data);
    check(!data[IRQ_BIT_ACQ_DONE], $sformatf(
          "IRQ_STATUS %02h at edge L + 1: ACQ_DONE not yet shown", data[7:0]));
    rd(ADDR_IRQ_STATUS, data);
    check(data[IRQ_BIT_ACQ_DONE], $sformatf(
          "IRQ_STATUS %02h after edge L + 1: ACQ_DONE set by the last pass", data[7:0]));
    rd(ADDR_EST_STATUS, data);
    check(data[1:0] == 2'd2 && data[7:4] == 1, $sformatf(
          "EST_STATUS %08h: TRACK after one pass", data));
    check(flags.strobe_edges.size() == 1 && flags.strobe_edges[0] == slot_edge(strobe + 1),
          "one strobe, the pass's own");
  endtask

  virtual task body();
    longint written;
    int estimates = 0;
    bit [31:0] data;
    attempts = 0;
    new_attempt = 0;
    results = 0;
    clamps_then = 0;
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    wr(ADDR_EST_SIGMA2, 32'hFFFF_FFFF);
    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ACQ_PASSES, 1);
    set_settle(5);
    set_est(1, 6, 7);
    wr(ADDR_IRQ_STATUS, 32'hFF);
    flags.clear();
    for (int i = 0; i < 40 && attempts < 3; i++) next_decision(1);
    check(attempts == 3 && results == 0, $sformatf(
          "%0d passes attempted, %0d with a result", attempts, results));
    rd(ADDR_EST_STATUS, data);
    check(data[1:0] == 2'd1 && data[7:4] == 0, $sformatf(
          "EST_STATUS %08h: in ACQUIRE, no pass done", data));
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_ACQ_EST + 4 * l, data);
      check(data == 0, $sformatf(
            "ACQ_EST[%0d] %0d: a pass without a result shows nothing", l, int'(data)));
    end
    check(strobes_after(slot_edge(2)) == 0, $sformatf(
          "no trim strobe from a pass without a result (%0d)", strobes_after(slot_edge(2))));
    rd(ADDR_IRQ_STATUS, data);
    check(data[7:0] == 0, $sformatf(
          "IRQ_STATUS %02h: no EST_RANGE, TRIM_RAIL or ACQ_DONE", data[7:0]));

    // Windows that started before the write keep the largest noise term. Passes after it have a
    // result, clamp nothing and land.
    wr(ADDR_EST_SIGMA2, 0);
    written = last_apb_slot();
    model_sync();
    while (sb.model.window.first + 16 < written) begin
      next_decision(1);
      model_sync();
    end
    attempts += new_attempt;
    new_attempt = 0;
    clamps_then = attempts * channels();
    attempts = 0;
    for (int i = 0; i < 40 && results == 0; i++) next_decision(0);
    check(results > 0, "a pass has a result once EST_SIGMA2 is 0");
    acq_done_edge();
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_ACQ_EST + 4 * l, data);
      if (data != 0) estimates++;
    end
    check(estimates > 0, $sformatf("ACQ_EST shows the pass's estimates (%0d nonzero)", estimates));
    rd(ADDR_EST_STATUS, data);
    check(int'(data[31:16]) == clamps_then, $sformatf(
          "EST_STATUS %08h: no clamp added with EST_SIGMA2 at 0", data));
    read_plane_status();
  endtask
endclass

// 5. MODE SWITCH BETWEEN STROBE AND LANDING OF A PASS
// A switch at frame sync taken after the strobe of an acquisition pass, up to its landing slot,
// writes the held pairs into the outgoing context and makes no landing commit. When the mode
// returns, its codes and skews are those of the pass, the pass is not counted, and it repeats.
class tic_test_audit_landing extends tic_audit_test;
  localparam longint Settle = 5;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("audit_landing", vif, seed);
    watchdog_cycles = 600000;
  endfunction

  task cut_landing();
    tic_window w;
    longint request;
    longint strobe;
    longint target;
    longint back;
    int outgoing = sb.model.mode;
    int held[LANES];
    int codes[LANES];
    bit moved[LANES];
    int moved_count = 0;
    int passes;
    bit [31:0] data;
    wr(ADDR_ERR, 32'h3F);
    wait_solved(w);
    if (w == null) return;
    request = w.last + EVENT_EDGE;
    wait_slot(request + 2);
    model_sync();
    check(sb.model.event_busy && sb.model.event_accept_slot == request, $sformatf(
          "mode %0d: the pass's event is accepted at E + CAL_EVENT", outgoing));
    if (!sb.model.event_busy) return;
    for (int l = 0; l < LANES; l++) begin
      moved[l] = sb.model.event_mask[l];
      held[l]  = sb.model.event_skew[l];
      codes[l] = sb.model.event_code[l];
      if (moved[l]) moved_count++;
    end
    rd(ADDR_EST_STATUS, data);
    passes = int'(data[7:4]);

    // the strobe goes out at k + TRIM_PREP, and the sync falls after it, up to the landing slot
    target = request + longint'(MOVE_PREP) + longint'(rng.range(1, int'(Settle) + 1));
    env.fe.schedule_mode(slot_edge(target), 1'(1 - outgoing), identity_map());
    env.traffic.sync_at(slot_edge(target));
    wr(ADDR_MODE, {30'b0, 1'b1, 1'(1 - outgoing)});
    wait_switch_taken(200);
    model_sync();
    strobe = sb.model.strobe_slots[$-1];
    check(strobe == request + longint'(MOVE_PREP), $sformatf(
          "pass strobed on slot k + TRIM_PREP = %0d (%0d)", request + longint'(MOVE_PREP), strobe));
    check(
        sb.model.commits[$].switched && sb.model.commits[$].slot == target &&
              target <= strobe + 1 + Settle,
        $sformatf(
        "switch on sync slot %0d, at most the landing slot %0d", target, strobe + 1 + Settle));
    wait_slot(strobe + Settle + 8);
    rd(ADDR_ERR, data);
    check(!data[ERR_MOVE_REFUSED] && !data[ERR_AUTO_DROPPED], $sformatf(
          "ERR %02h: a switch after the strobe refuses nothing", data[5:0]));
    rd(ADDR_STATUS, data);
    check(!data[4], $sformatf("STATUS %08h: no event busy after the switch", data));

    // back to the outgoing mode
    wait_slots(40);
    switch_now(1'(outgoing), identity_map(), back);
    note($sformatf(
         "mode %0d: pass strobed on slot %0d, switch on sync slot %0d, back on slot %0d",
         outgoing,
         strobe,
         target,
         back
         ));
    wait_slots(2 + int'(Settle));
    for (int l = 0; l < LANES; l++) begin
      if (!moved[l]) continue;
      rd(BASE_SKEW + 4 * l, data);
      check(int'($signed(data)) == held[l], $sformatf(
            "mode %0d SKEW[%0d] %0d is the held pair %0d", outgoing, l, int'($signed(data)), held[l]
            ));
      rd(BASE_TRIM_CODE + 4 * l, data);
      check(int'(data) == codes[l], $sformatf(
            "mode %0d TRIM_CODE[%0d] %0d includes the move (%0d)", outgoing, l, data, codes[l]));
    end
    check(moved_count > 0, "the pass moved some channel");
    rd(ADDR_EST_STATUS, data);
    check(
        data[1:0] == 2'd1 && int'(data[7:4]) == passes, $sformatf(
        "EST_STATUS %08h: still in ACQUIRE with %0d passes, the cut pass not counted", data, passes
        ));

    // the cut pass repeats and lands
    flags.clear();
    for (int i = 0; i < 40; i++) begin
      wait_decisions(1);
      rd(ADDR_EST_STATUS, data);
      if (int'(data[7:4]) > passes) break;
    end
    check(int'(data[7:4]) == passes + 1 && flags.strobe_edges.size() > 0, $sformatf(
          "EST_STATUS %08h: the pass repeats and lands", data));
  endtask

  virtual task body();
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    set_settle(int'(Settle));
    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ACQ_PASSES, 15);
    set_est(1, 6, 7);
    cut_landing();
    switch_mode_now(1);
    cut_landing();
    read_working_set_all();
    read_plane_status();
  endtask
endclass

// 6. AUTOMATIC EVENTS AGAINST SLOT K - 1
// A tracking request at edge k is judged on the state after slot k - 1, so a software move that
// lands on slot k - 1, or an apply taken on that slot, no longer blocks it, while one that lands or
// is taken on slot k still does. Its held pairs use the steps after the register writes of edge k,
// so a TRIM_STEP write completing at edge k counts and one at edge k + 1 does not. The expected
// pairs are formed from SKEW, TRIM_CODE and TRIM_STEP as read around the request.
class tic_test_audit_accept extends tic_audit_test;
  localparam int MoveCodes = 3;  // codes of the move that pushes d of the lane past the threshold
  int lane;  // channel of group 0 that the moves and the tracking events act on
  int settle;
  int threshold;  // TRIM_THRESHOLD of the cases
  int accepted_cases;
  int dropped_cases;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("audit_accept", vif, seed);
    watchdog_cycles = 2000000;
    accepted_cases = 0;
    dropped_cases = 0;
  endfunction

  function int sign_of_skew(int d);
    return (d > 0) ? 1 : -1;
  endfunction

  function int clamped(longint d);
    if (d > longint'(SKEW_LIMIT)) return SKEW_LIMIT;
    if (d < -longint'(SKEW_LIMIT)) return -SKEW_LIMIT;
    return int'(d);
  endfunction

  function int read_signed(bit [31:0] data);
    return int'($signed(data));
  endfunction

  // Codes of a move that takes d of the lane away from zero, or back toward it, inside the code
  // range. A move of n codes changes d by -n x step.
  function int move_codes(bit away);
    int code = sb.model.code[sb.model.mode][lane];
    int codes = (sb.model.work[sb.model.mode].skew[lane] >= 0) ? -MoveCodes : MoveCodes;
    if (!away) codes = -codes;
    if (code + codes < 1 || code + codes > 126) codes = -codes;
    return codes;
  endfunction

  function bit lane_large(int margin = 0);
    int d = sb.model.work[sb.model.mode].skew[lane];
    return (d < 0 ? -d : d) >= threshold + 600 + margin;
  endfunction

  function bit applied_on(longint slot);
    foreach (sb.model.commits[i])
    if (sb.model.commits[i].slot == slot && sb.model.commits[i].applied == 3'b001) return 1;
    return 0;
  endfunction

  // TRIM_STAGE of every lane at its running code, and the chosen lane codes away from it
  task stage_codes(int codes);
    model_sync();
    for (int l = 0; l < LANES; l++) begin
      int want = sb.model.code[sb.model.mode][l] + ((l == lane) ? codes : 0);
      if (sb.model.trim_stage[l] != want) wr(BASE_TRIM_STAGE + 4 * l, 32'(want));
    end
  endtask

  function bit staged(int codes);
    for (int l = 0; l < LANES; l++)
    if (sb.model.trim_stage[l] != sb.model.code[sb.model.mode][l] + ((l == lane) ? codes : 0))
      return 0;
    return 1;
  endfunction

  // A decided window of the running mode whose tracker ran on group 0 and whose request is a
  // tracking event, because no pass of either group completed, with nothing busy or waiting, a
  // move staged where one is wanted, and lead slots left before its request. With beyond set, the
  // lane's d must also lie well past TRIM_THRESHOLD, so that the request is an event on it.
  task wait_tracked(longint lead, int codes, bit beyond, output tic_window found);
    int unstaged = 0;
    int idle = 0;
    int busy = 0;
    int near_zero = 0;
    int late = 0;
    found = null;
    for (int i = 0; i < 200 && found == null; i++) begin
      tic_window w;
      int d;
      wait_decisions(1);
      model_sync();
      w = sb.model.last_decision;
      d = sb.model.work[sb.model.mode].skew[lane];
      if (d < 0) d = -d;
      if (codes != 0 && !staged(codes)) begin
        unstaged++;
        if (!sb.model.event_busy) stage_codes(codes);
        continue;
      end
      if (w.mode != sb.model.mode || !w.tracker_ran[0] || w.solved[0] || w.solved[1]) begin
        idle++;
        continue;
      end
      if (sb.model.event_busy || sb.model.cal_pending || sb.model.switch_pending ||
          sb.model.apply_pending) begin
        busy++;
        continue;
      end
      if (beyond && d < w.cfg.threshold + 600) begin
        near_zero++;
        continue;
      end
      if (slot_now() + lead > w.last + EVENT_EDGE) begin
        late++;
        continue;
      end
      found = w;
    end
    check(found != null, $sformatf(
          "a tracker update with time left before its request within 200 windows (skipped: %0d restaged, %0d without tracker, %0d busy, %0d with d of lane %0d small, %0d late)",
          unstaged,
          idle,
          busy,
          near_zero,
          lane,
          late
          ));
  endtask

  // A software move of the lane far enough to put its d past the threshold, landed. Tracking
  // events pull such a d back by one step per window and move a code each time, which unstages a
  // move, so the threshold is raised to the skew limit around the push and restored after it. The
  // first window that starts with the threshold restored then sees d past it, with the codes as
  // staged, and the tracking events of earlier windows have all landed. A d already a step past
  // that is left, because the tracker moves it by far less than a step over the windows between,
  // and pushing it every time would walk it to the skew limit.
  task push_lane();
    int codes;
    wr(ADDR_TRIM_THRESHOLD, 32'(SKEW_LIMIT));
    wait_window_after(last_apb_slot());
    wait_slot(sb.model.last_decision.first - 1 + EVENT_EDGE + 1);
    model_sync();
    if (sb.model.event_busy) wait_event_done(600);
    if (!lane_large(int'(STEP_RESET))) begin
      codes = move_codes(1);
      stage_codes(codes);
      freeze(1);
      wr(ADDR_TRIM_MOVE, 1);
      freeze(0);
      wait_event_done(600);
      check(lane_large(), $sformatf(
            "move of %0d codes puts d of lane %0d past the threshold (%0d)",
            codes,
            lane,
            sb.model.work[sb.model.mode].skew[lane]
            ));
      stage_codes(0);
    end
    wr(ADDR_TRIM_THRESHOLD, 32'(threshold));
  endtask

  function void count_case(bit accept);
    if (accept) accepted_cases++;
    else dropped_cases++;
  endfunction

  // Busy bit read at edge k + 2, the first read that shows an event accepted at edge k, then the
  // drop flag and the lane's d as the request found it
  task after_request(longint k, bit accept, string tag, output int d_request);
    bit [31:0] data;
    read_at(ADDR_STATUS, k + 2, data);
    check(data[4] == accept && !data[2], $sformatf(
          "%s: STATUS %08h at edge k + 2, TRIM_BUSY %0d and no apply pending", tag, data, accept));
    rd(ADDR_ERR, data);
    check(data[ERR_AUTO_DROPPED] == !accept && !data[ERR_APPLY_REFUSED] &&
              !data[ERR_MOVE_REFUSED], $sformatf(
          "%s: ERR %02h, the request %0s", tag, data[5:0], accept ? "accepted" : "dropped"));
    rd(BASE_SKEW + 4 * lane, data);
    d_request = read_signed(data);
    model_sync();
    check(!accept || (sb.model.event_busy && !sb.model.event_strobed), $sformatf(
          "%s: d of lane %0d read before the event's strobe", tag, lane));
  endtask

  // After the event's landing the lane holds its pair and its code has moved by one toward d
  task expect_landed(tic_window w, bit accept, int code, int step, int d_request, string tag);
    longint k = w.last + EVENT_EDGE;
    bit [31:0] data;
    int sign = sign_of_skew(d_request);
    int want_skew = accept ? clamped(longint'(d_request) - longint'(sign) * longint'(step)) :
        d_request;
    int want_code = accept ? code + sign : code;
    int strobes;
    wait_event_done(600);
    wait_slots(2);
    rd(BASE_SKEW + 4 * lane, data);
    check(read_signed(data) == want_skew, $sformatf(
          "%s: SKEW[%0d] %0d after the landing, %0d expected from d %0d and step %0d",
          tag,
          lane,
          read_signed(
              data
          ),
          want_skew,
          d_request,
          step
          ));
    rd(BASE_TRIM_CODE + 4 * lane, data);
    check(int'(data) == want_code, $sformatf(
          "%s: TRIM_CODE[%0d] %0d, %0d expected", tag, lane, int'(data), want_code));
    strobes = strobes_after(slot_edge(k));
    check(strobes == (accept ? 1 : 0), $sformatf(
          "%s: %0d strobes after the request, %0d expected", tag, strobes, accept ? 1 : 0));
    check(slot_now() < w.last + 256 + WRITE_EDGE, $sformatf(
          "%s: landing read before the next window's write-backs", tag));
  endtask

  // Software move landing on slot k - 1 (accepted) or on slot k (dropped)
  task landing_case(bit on_request);
    tic_window w;
    longint k;
    longint land;
    longint move_slot;
    int codes;
    int code;
    int step;
    int d_before;
    int d_landed;
    int d_request;
    bit [31:0] data;
    string tag = on_request ? "move landing on slot k" : "move landing on slot k - 1";
    model_sync();
    codes = move_codes(!on_request);
    stage_codes(codes);
    wait_tracked(longint'(MOVE_PREP) + 80, codes, on_request, w);
    if (w == null) return;
    count_case(!on_request);
    k = w.last + EVENT_EDGE;
    land = on_request ? k : k - 1;
    move_slot = land - 1 - longint'(settle) - longint'(MOVE_PREP);
    freeze(1);
    rd(BASE_SKEW + 4 * lane, data);
    d_before = read_signed(data);
    rd(BASE_TRIM_CODE + 4 * lane, data);
    code = int'(data);
    rd(BASE_TRIM_STEP + 4 * lane, data);
    step = int'(data);
    wr(ADDR_ERR, 32'h3F);
    flags.clear();
    wr_at(ADDR_TRIM_MOVE, 1, slot_edge(move_slot));
    freeze(0);
    model_sync();
    check(sb.model.event_busy && sb.model.event_kind == EVENT_SOFTWARE &&
              sb.model.event_accept_slot == move_slot && sb.model.event_mask[lane], $sformatf(
          "%s: move of lane %0d accepted at edge %0d", tag, lane, move_slot));
    d_landed = clamped(longint'(d_before) - longint'(codes) * longint'(step));
    note($sformatf(
         "%s: lane %0d moved %0d codes at edge k - %0d, d %0d to %0d, request at edge %0d",
         tag,
         lane,
         codes,
         k - move_slot,
         d_before,
         d_landed,
         k
         ));
    after_request(k, !on_request, tag, d_request);
    check(sb.model.land_slots.size() > 0 && sb.model.land_slots[$] == land, $sformatf(
          "%s: the move landed on slot %0d", tag, land));
    check(d_request == d_landed, $sformatf(
          "%s: SKEW[%0d] %0d after the landing, %0d expected", tag, lane, d_request, d_landed));
    expect_landed(w, !on_request, code + codes, step, d_request, tag);
  endtask

  // Offsets staged as they stand, ahead of the push, because the transfers take longer than a window
  task stage_offsets();
    bit [31:0] data;
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_OFFSET + 4 * l, data);
      wr(BASE_OFFSET_STAGE + 4 * l, data);
    end
  endtask

  // Offset apply at frame sync taken on slot k - 1 (accepted) or on slot k (dropped)
  task apply_case(bit on_request);
    tic_window w;
    longint k;
    longint take;
    int code;
    int step;
    int d_request;
    bit [31:0] data;
    string tag = on_request ? "apply taken on slot k" : "apply taken on slot k - 1";
    wait_tracked(40, 0, 1, w);
    if (w == null) return;
    count_case(!on_request);
    k = w.last + EVENT_EDGE;
    take = on_request ? k : k - 1;
    wr(ADDR_ERR, 32'h3F);
    flags.clear();
    env.traffic.sync_at(slot_edge(take));
    wr(ADDR_APPLY, 32'h101);
    rd(BASE_TRIM_CODE + 4 * lane, data);
    code = int'(data);
    rd(BASE_TRIM_STEP + 4 * lane, data);
    step = int'(data);
    check(last_apb_slot() < take - 1, $sformatf("%s: apply armed ahead of the sync", tag));
    after_request(k, !on_request, tag, d_request);
    check(applied_on(take), $sformatf("%s: apply committed on sync slot %0d", tag, take));
    expect_landed(w, !on_request, code, step, d_request, tag);
  endtask

  // TRIM_STEP of the lane written at edge k (used) or at edge k + 1 (not used)
  task step_case(bit after);
    tic_window w;
    longint k;
    int code;
    int step;
    int new_step;
    int d_request;
    bit [31:0] data;
    string tag = after ? "TRIM_STEP written at edge k + 1" : "TRIM_STEP written at edge k";
    wait_tracked(40, 0, 1, w);
    if (w == null) return;
    count_case(1);
    k = w.last + EVENT_EDGE;
    rd(BASE_TRIM_CODE + 4 * lane, data);
    code = int'(data);
    rd(BASE_TRIM_STEP + 4 * lane, data);
    step = int'(data);
    new_step = step + rng.range(300, 700) * ((rng.range(0, 1) == 0) ? -1 : 1);
    if (new_step < STEP_LOWEST) new_step = step + 500;
    wr(ADDR_ERR, 32'h3F);
    flags.clear();
    wr_at(BASE_TRIM_STEP + 4 * lane, 32'(new_step), slot_edge(k + (after ? 1 : 0)));
    rd(ADDR_ERR, data);
    check(!data[ERR_AUTO_DROPPED], $sformatf("%s: ERR %02h, the request accepted", tag, data[5:0]));
    rd(BASE_SKEW + 4 * lane, data);
    d_request = read_signed(data);
    note($sformatf(
         "%s: lane %0d step %0d to %0d, d %0d at the request", tag, lane, step, new_step, d_request
         ));
    expect_landed(w, 1, code, after ? step : new_step, d_request, tag);
    wr(BASE_TRIM_STEP + 4 * lane, 32'(step));
  endtask

  task rounds();
    lane = rng.range(1, channels() - 1);
    note($sformatf("mode %0d: lane %0d, SETTLE %0d", sb.model.mode, lane, settle));
    landing_case(0);
    push_lane();
    landing_case(1);
    stage_offsets();
    push_lane();
    apply_case(0);
    stage_offsets();
    push_lane();
    apply_case(1);
    push_lane();
    step_case(0);
    push_lane();
    step_case(1);
  endtask

  virtual task body();
    bit [31:0] data;
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    settle = rng.range(1, 5);
    set_settle(settle);
    rd(ADDR_TRIM_THRESHOLD, data);
    threshold = int'(data);
    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ACQ_PASSES, 1);
    set_est(1, 6, 7);
    rounds();
    switch_mode_now(1);
    rounds();
    check(accepted_cases == 8 && dropped_cases == 4, $sformatf(
          "acceptance cases run: %0d of 8 with the request accepted, %0d of 4 with it dropped",
          accepted_cases,
          dropped_cases
          ));
    read_working_set_all();
    read_plane_status();
    model_sync();
    note($sformatf(
         "%0d automatic events accepted, %0d dropped", sb.model.auto_accepted, sb.model.auto_dropped
         ));
  endtask
endclass

// 7. TRACKER START ON THE FIRST WINDOW SUM
// In TRACK the MSD bank sums each window, and the tracker runs on a window with a committed count of
// at least 2^(w - 1). The landing on slot L of the last acquisition event clears C at the first window
// start S >= L, and no tracker update comes before that clear reaches the estimators. The first
// update must therefore fall on the first window with S >= L that qualifies with enough eligible
// slots, whatever BETA_K, and no window that starts before L may update. SKEW is read between that
// decision and its write-backs, and again after them, and the scoreboard holds both reads to the
// model.
class tic_test_audit_track_start extends tic_audit_test;
  localparam longint Settle = 5;
  int beta;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("audit_track_start", vif, seed);
    watchdog_cycles = 600000;
    beta = 16;
  endfunction

  virtual task body();
    bit [31:0] data;
    int earlier[LANES];
    int moved = 0;
    int skipped = 0;
    int before_clear = 0;
    int early_updates = 0;
    longint land = -1;
    longint needed;
    longint window;
    tic_window update = null;
    void'($value$plusargs("BETA_K=%d", beta));
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ACQ_PASSES, 1);
    set_settle(int'(Settle));
    set_est(1, beta, 7);

    // one pass, then tracking
    for (int i = 0; i < 200 && sb.model.seq[0][0].state != SEQ_TRACK; i++) wait_decisions(1);
    check(sb.model.seq[0][0].state == SEQ_TRACK, "group 0 reaches TRACK after one pass");
    if (sb.model.land_slots.size() > 0) land = sb.model.land_slots[$];
    check(land >= 0 && flags.strobe_edges.size() > 0 &&
              flags.strobe_edges[$] == slot_edge(land - Settle), $sformatf(
          "acquisition landing on slot %0d, its strobe seen at edge S + %0d of it",
          land,
          (flags.strobe_edges.size() > 0) ? flags.strobe_edges[$] - slot_edge(land - Settle) : -1
          ));

    // Windows that start before the landing belong to the pass and must not update. From the first
    // window start at or after the landing, every window that qualifies with at least 2^(w - 1)
    // eligible slots must update.
    for (int i = 0; i < 700 && update == null; i++) begin
      tic_window w;
      wait_decisions(1);
      w = sb.model.last_decision;
      needed = (longint'(1) << w.cfg.window_log2) >> 1;
      if (w.first < land) begin
        before_clear++;
        if (w.tracker_ran[0]) early_updates++;
        continue;
      end
      if (w.tracker_ran[0]) update = w;
      else if (w.passed[0] && w.eligible[0] >= needed) skipped++;
    end
    note($sformatf(
         "landing on slot %0d, %0d windows decided in TRACK that started before it",
         land,
         before_clear
         ));
    check(early_updates == 0, $sformatf(
          "no tracker update on a window that started before the landing (%0d seen)", early_updates));
    check(update != null, $sformatf("a tracker update within 700 windows at BETA_K %0d", beta));
    if (update == null) return;
    window = longint'(1) << update.cfg.window_log2;
    needed = window >> 1;
    check(update.eligible[0] >= needed && update.eligible[0] <= window && skipped == 0, $sformatf(
          "first update on window %0d..%0d of %0d eligible slots (2^(w - 1) = %0d), %0d qualified windows from slot %0d before it",
          update.first,
          update.last,
          update.eligible[0],
          needed,
          skipped,
          land
          ));
    check(slot_now() + 3 * LANES + 16 < update.last + WRITE_EDGE + 2 * LANES,
          "SKEW read before the window's skew write-backs");
    for (int l = 0; l < channels(); l++) begin
      rd(BASE_SKEW + 4 * l, data);
      earlier[l] = int'($signed(data[15:0]));
    end
    wait_slot(update.last + EVENT_EDGE + 1);
    for (int l = 0; l < channels(); l++) begin
      rd(BASE_SKEW + 4 * l, data);
      if (int'($signed(data[15:0])) != earlier[l]) moved++;
    end
    check(moved > 0, $sformatf("the first update moves the skew of %0d channels", moved));
    read_plane_status();
  endtask
endclass

// 8. GENERATION AND STEP OF AN ACQUISITION EVENT
// A skew apply or an EST_REF change taken on slot k - 2, k - 1 or k of an acquisition request at
// edge k. The generation after slot k - 1 is the one the request must match, so both drop it on
// slots k - 2 and k - 1. The apply on slot k is still pending after slot k - 1 and drops it too,
// and the reference change on slot k leaves it alone. A TRIM_STEP write between the read point and
// the request counts for the held pair of its channel but not for the split.
class tic_test_audit_generation extends tic_audit_test;
  localparam int RefLow = 0;
  localparam int RefHigh = 1;
  int est_ref;
  int settle;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("audit_generation", vif, seed);
    watchdog_cycles = 3000000;
  endfunction

  function int read_signed(bit [31:0] data);
    return int'($signed(data));
  endfunction

  function int clamped(longint d);
    if (d > longint'(SKEW_LIMIT)) return SKEW_LIMIT;
    if (d < -longint'(SKEW_LIMIT)) return -SKEW_LIMIT;
    return int'(d);
  endfunction

  function bit skew_applied_on(longint slot);
    foreach (sb.model.commits[i])
    if (sb.model.commits[i].slot == slot && sb.model.commits[i].applied == 3'b100) return 1;
    return 0;
  endfunction

  task write_est_ref(int value, longint e);
    bit [31:0] data = {7'b0, 1'b1, 3'b0, 5'(value), 3'b0, 5'd7, 2'b0, 5'd6, 1'b0};
    if (e < 0) wr(ADDR_EST_CTRL, data);
    else wr_at(ADDR_EST_CTRL, data, e);
    est_ref = value;
  endtask

  // Status read at edge k + 2, or as soon after it as the last write allows and well before the
  // strobe, then the drop flag, and the strobes of the pass once it had time to land
  task expect_request(longint k, bit accept, string tag);
    bit [31:0] data;
    int strobes;
    longint status_slot = k + 2;
    if (slot_now() + 6 > status_slot) status_slot = slot_now() + 6;
    read_at(ADDR_STATUS, status_slot, data);
    check(data[4] == accept && !data[2], $sformatf(
          "%s: STATUS %08h at edge k + %0d, TRIM_BUSY %0d and no apply pending",
          tag,
          data,
          status_slot - k,
          accept
          ));
    rd(ADDR_ERR, data);
    check(data[ERR_AUTO_DROPPED] == !accept && !data[ERR_APPLY_REFUSED] && !data[ERR_MOVE_REFUSED],
          $sformatf("%s: ERR %02h, the request %0s", tag, data[5:0], accept ? "accepted" : "dropped"
          ));
    wait_slot(k + MOVE_PREP + longint'(settle) + 16);
    model_sync();
    check(!sb.model.event_busy, $sformatf("%s: no event busy after the landing time", tag));
    strobes = strobes_after(slot_edge(k));
    check(strobes == (accept ? 1 : 0), $sformatf(
          "%s: %0d strobes after the request, %0d expected", tag, strobes, accept ? 1 : 0));
    note($sformatf("%s: request at edge %0d %0s", tag, k, accept ? "accepted" : "dropped"));
  endtask

  // Skew apply at the frame sync of slot k - back
  task skew_apply_case(int back);
    tic_window w;
    longint k;
    longint take;
    bit [31:0] data;
    string tag = $sformatf("skew apply on slot k - %0d", back);
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_SKEW + 4 * l, data);
      wr(BASE_SKEW_STAGE + 4 * l, data);
    end
    wait_solved(w);
    if (w == null) return;
    k = w.last + EVENT_EDGE;
    take = k - longint'(back);
    wr(ADDR_ERR, 32'h3F);
    flags.clear();
    env.traffic.sync_at(slot_edge(take));
    freeze(1);
    wr(ADDR_APPLY, 32'h104);
    freeze(0);
    check(last_apb_slot() < take - 1, $sformatf("%s: apply armed ahead of the sync", tag));
    expect_request(k, 0, tag);
    model_sync();
    check(skew_applied_on(take), $sformatf("%s: skew apply committed on sync slot %0d", tag, take));
  endtask

  // EST_CTRL write that changes EST_REF at edge k - back - 1, which the generation takes on slot
  // k - back
  task ref_change_case(int back);
    tic_window w;
    longint k;
    string tag = $sformatf("EST_REF change on slot k - %0d", back);
    wait_solved(w);
    if (w == null) return;
    k = w.last + EVENT_EDGE;
    wr(ADDR_ERR, 32'h3F);
    flags.clear();
    write_est_ref(est_ref == RefLow ? RefHigh : RefLow, slot_edge(k - longint'(back) - 1));
    expect_request(k, back == 0, tag);
  endtask

  // TRIM_STEP of a moved channel written between the read point and the request
  task step_case();
    tic_window w;
    longint k;
    longint e;
    int group;
    int size;
    int lane = -1;
    int d_read;
    int code_before;
    int code_after;
    int step_before;
    int new_step;
    int estimate;
    int want;
    int want_old;
    bit [31:0] data;
    string tag = "TRIM_STEP between the read point and the request";
    wait_solved(w);
    if (w == null) return;
    k = w.last + EVENT_EDGE;
    group = w.solved[0] ? 0 : 1;
    size = channels();
    for (int c = 0; c < size && lane < 0; c++) begin
      int l = group * size + c;
      if (c != w.cfg.est_ref % size && w.solve_code[l] != sb.model.code[sb.model.mode][l]) lane = l;
    end
    if (lane < 0) begin
      note($sformatf("%s: the pass of window %0d moves no code, case not run", tag, w.last));
      return;
    end
    rd(BASE_SKEW + 4 * lane, data);
    d_read = read_signed(data);
    rd(BASE_TRIM_CODE + 4 * lane, data);
    code_before = int'(data);
    rd(BASE_TRIM_STEP + 4 * lane, data);
    step_before = int'(data);
    new_step = step_before + rng.range(300, 900) * ((rng.range(0, 1) == 0) ? -1 : 1);
    if (new_step < STEP_LOWEST) new_step = step_before + 600;
    wr(ADDR_ERR, 32'h3F);
    flags.clear();
    e = slot_edge(w.last + DECIDE_EDGE) + longint'(rng.range(1, 40));
    if (e < edge_now() + 8) e = edge_now() + 8;
    if (e >= slot_edge(k)) e = slot_edge(k) - 1;
    wr_at(BASE_TRIM_STEP + 4 * lane, 32'(new_step), e);
    expect_request(k, 1, tag);
    rd(BASE_ACQ_EST + 4 * lane, data);
    estimate = read_signed(data);
    rd(BASE_TRIM_CODE + 4 * lane, data);
    code_after = int'(data);
    rd(BASE_SKEW + 4 * lane, data);
    want = clamped(longint'(d_read) + longint'(estimate) -
                   (longint'(code_after) - longint'(code_before)) * longint'(new_step));
    want_old = clamped(longint'(d_read) + longint'(estimate) -
                       (longint'(code_after) - longint'(code_before)) * longint'(step_before));
    note($sformatf(
         "%s: lane %0d step %0d to %0d at E + %0d, code %0d to %0d, d %0d, s %0d, pair %0d",
         tag,
         lane,
         step_before,
         new_step,
         e - slot_edge(
             w.last
         ),
         code_before,
         code_after,
         d_read,
         estimate,
         read_signed(
             data
         )
         ));
    check(read_signed(data) == want, $sformatf(
          "%s: SKEW[%0d] %0d after the landing, %0d expected with the step of the request (%0d with the read point's)",
          tag,
          lane,
          read_signed(
              data
          ),
          want,
          want_old
          ));
    model_sync();
    check(sb.model.work[sb.model.mode].skew[lane] == want, $sformatf(
          "%s: the model holds SKEW[%0d] %0d, %0d expected",
          tag,
          lane,
          sb.model.work[sb.model.mode].skew[lane],
          want
          ));
    wr(BASE_TRIM_STEP + 4 * lane, 32'(step_before));
  endtask

  task rounds();
    note($sformatf("mode %0d: SETTLE %0d", sb.model.mode, settle));
    skew_apply_case(1);
    skew_apply_case(2);
    skew_apply_case(0);
    ref_change_case(1);
    ref_change_case(2);
    ref_change_case(0);
    step_case();
    step_case();
  endtask

  virtual task body();
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    settle = rng.range(1, 5);
    set_settle(settle);
    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ACQ_PASSES, 15);
    write_est_ref(RefLow, -1);
    rounds();
    switch_mode_now(1);
    rounds();
    read_working_set_all();
    read_plane_status();
    model_sync();
    note($sformatf(
         "%0d automatic events accepted, %0d dropped", sb.model.auto_accepted, sb.model.auto_dropped
         ));
  endtask
endclass

// FACTORY
function automatic tic_test audit_test_for(string name, virtual tic_tb_if vif,
                                           longint unsigned seed);
  case (name)
    "audit_windows": begin
      tic_test_audit_windows t = new(vif, seed);
      return t;
    end
    "audit_qual_irq": begin
      tic_test_audit_qual_irq t = new(vif, seed);
      return t;
    end
    "audit_events": begin
      tic_test_audit_events t = new(vif, seed);
      return t;
    end
    "audit_sigma2": begin
      tic_test_audit_sigma2 t = new(vif, seed);
      return t;
    end
    "audit_landing": begin
      tic_test_audit_landing t = new(vif, seed);
      return t;
    end
    "audit_accept": begin
      tic_test_audit_accept t = new(vif, seed);
      return t;
    end
    "audit_track_start": begin
      tic_test_audit_track_start t = new(vif, seed);
      return t;
    end
    "audit_generation": begin
      tic_test_audit_generation t = new(vif, seed);
      return t;
    end
    default: return null;
  endcase
endfunction
