// ACQUISITION END AND LOOP COMMITS

// First edge after clear() whose pin sample shows irq_o high
class tic_irq_probe extends tic_pin_listener;
  longint first_high;

  function new();
    clear();
  endfunction

  function void clear();
    first_high = -1;
  endfunction

  virtual function void observe(pin_sample_t sample);
    if (sample.rst_ni === 1'b1 && sample.irq === 1'b1 && first_high < 0)
      first_high = sample.edge_count;
  endfunction
endclass

// 1. ACQ_PASSES OF THE PASS WINDOW
// A transfer that completes at edge S + d rewrites ACQ_PASSES, S being the first slot of the window
// that completes the first pass. The window takes the value as it stands after its edge S + 16, and
// the landing of its pass ends acquisition when that value is 1. The write is swept over the pass
// window and the next one, from 1 to 3 and from 3 to 1. ACQ_DONE must reach irq_o at the edge after
// the landing slot, and EST_STATUS must show the state and pass count.
class tic_test_acq_passes_window extends tic_cal_test;
  localparam int BlockLog2 = 10;
  localparam longint WindowSize = 256;
  localparam int RandomOffsets = 3;

  tic_irq_probe irq_probe;
  longint landings[$];

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("acq_passes_window", vif, seed);
    watchdog_cycles = 3000000;
  endfunction

  task start_plane(int passes);
    hw_reset();
    wr(ADDR_ACQ_SETTLED, 1);
    wr(ADDR_ACQ_PASSES, 32'(passes));
    wr(ADDR_IRQ_ENABLE, 32'h80);
    set_est(1, 12, BlockLog2);
  endtask

  // First slot of the window that the clear of the first pass applies to
  task find_clear(output longint first);
    first = -1;
    for (int i = 0; i < 1000 && first < 0; i++) begin
      wait_slots(8);
      model_sync();
      if (sb.model.seq[0][0].state == SEQ_ACQUIRE && sb.model.seq[0][0].phase == PHASE_COLLECT)
        first = sb.model.window.first;
    end
    check(first >= 0, "the first pass starts collecting");
  endtask

  // Landing slots of the acquisition events since the last start, as the model strobes them
  task watch_landings();
    forever begin
      @(vif.drv_cb);
      if (sb.model.event_busy && sb.model.event_strobed && !sb.model.event_cal &&
          sb.model.event_kind == EVENT_ACQUIRE &&
          (landings.size() == 0 || landings[$] != sb.model.event_land_slot))
        landings.push_back(sb.model.event_land_slot);
    end
  endtask

  task wait_landing(int count, output longint landing);
    landing = -1;
    for (int i = 0; i < 8000 && landings.size() < count; i++) @(vif.drv_cb);
    check(landings.size() >= count, $sformatf("acquisition landing %0d is strobed", count));
    if (landings.size() < count) return;
    landing = landings[count-1];
    wait_slot(landing + 8);
  endtask

  // irq_o, IRQ_STATUS and EST_STATUS after the landing of pass number passes. irq_o has risen
  // at no landing before this one.
  task check_landing(longint landing, int passes, bit tracking, string tag);
    bit [31:0] data;
    longint rise = (irq_probe.first_high < 0) ? -1 : irq_probe.first_high - sb.model.slot0_edge;
    if (tracking)
      check(
          rise == landing + 2, $sformatf(
          "%s: irq_o rises in the sample of edge %0d, expected L + 2 = %0d", tag, rise, landing + 2
          ));
    else
      check(rise < 0, $sformatf(
            "%s: irq_o stays low after the landing on slot %0d (high from edge %0d)",
            tag,
            landing,
            rise
            ));
    rd(ADDR_IRQ_STATUS, data);
    check(data[IRQ_BIT_ACQ_DONE] == tracking, $sformatf(
          "%s: IRQ_STATUS %02h, ACQ_DONE expected %0b", tag, data[7:0], tracking));
    rd(ADDR_EST_STATUS, data);
    check(data[1:0] == (tracking ? 2'd2 : 2'd1) && int'(data[7:4]) == passes, $sformatf(
          "%s: EST_STATUS %08h, expected state %0d after %0d passes",
          tag,
          data,
          tracking ? 2 : 1,
          passes
          ));
    note($sformatf("%s: landing on slot %0d, EST_STATUS %08h", tag, landing, data));
  endtask

  task one_write(int from, int to, longint offset);
    longint clear_first;
    longint pass_first;
    longint pass_last;
    longint landing;
    longint window_size;
    tic_window pass_window;
    int used = (offset <= TAP_DELAY) ? to : from;
    string tag = $sformatf("ACQ_PASSES %0d to %0d at S + %0d", from, to, offset);

    start_plane(from);
    irq_probe.clear();
    landings.delete();
    find_clear(clear_first);
    if (clear_first < 0) return;
    window_size = longint'(1) << sb.model.window.cfg.window_log2;
    pass_first  = clear_first + (longint'(1) << BlockLog2) - window_size;
    pass_last   = pass_first + window_size - 1;

    // Write, and take the pass window from the model while it runs
    if (offset <= 24) begin
      wr_at(ADDR_ACQ_PASSES, 32'(to), slot_edge(pass_first + offset));
      wait_slot(pass_first + 28);
      model_sync();
      pass_window = sb.model.window;
    end else begin
      wait_slot(pass_first + TAP_DELAY + 2);
      model_sync();
      pass_window = sb.model.window;
      wr_at(ADDR_ACQ_PASSES, 32'(to), slot_edge(pass_first + offset));
    end
    check(window_size == WindowSize, $sformatf("%s: window of %0d slots", tag, window_size));
    check(pass_window.first == pass_first && pass_window.cfg.acq_passes == used, $sformatf(
          "%s: window from slot %0d holds ACQ_PASSES %0d, expected %0d",
          tag,
          pass_window.first,
          pass_window.cfg.acq_passes,
          used
          ));

    // The write can come after the first landing in the small build
    wait_slot(pass_last + DECIDE_EDGE + 1);
    model_sync();
    check(pass_window.solved[0], $sformatf(
          "%s: the first pass completes on window %0d..%0d", tag, pass_first, pass_last));
    wait_landing(1, landing);
    if (landing < 0) return;
    check_landing(landing, 1, used == 1, tag);
    if (used == 1) return;

    // The next pass takes the value written
    wait_landing(2, landing);
    if (landing < 0) return;
    check_landing(landing, 2, to <= 2, {tag, ", second pass"});
  endtask

  virtual task body();
    longint offsets[$] = '{
        0,
        12,
        15,
        16,
        17,
        18,
        47,
        48,
        49,
        WindowSize / 2,
        WindowSize - 1,
        WindowSize,
        WindowSize + 15,
        WindowSize + 16,
        WindowSize + 17,
        WindowSize + 48,
        3 * WindowSize / 2,
        2 * WindowSize - 1
    };
    for (int i = 0; i < RandomOffsets; i++)
      offsets.push_back(longint'(rng.range(0, int'(2 * WindowSize) - 1)));

    irq_probe = new();
    env.mon.add_listener(irq_probe);
    fork
      watch_landings();
    join_none
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.add_tone(0, 1500.0, 0.09, 0.3);
    env.fe.noise_rms = 1.0;
    env.traffic.sync_period = 0;
    foreach (offsets[i]) one_write(1, 3, offsets[i]);
    foreach (offsets[i]) one_write(3, 1, offsets[i]);
    read_plane_status();
  endtask
endclass

// 2. LOOP COMMIT OF A LATE RUN
// A late offset and gain run with no window waiting presents no write-back, so the event edge of
// its window requests no loop commit. STATUS is read 20 edges after E + CAL_EVENT of the first
// window, of the first window after a calibration reset and after each mode switch, and around
// the first late run of the ramp. The bank must move exactly when write-backs were presented.
class tic_test_loop_commit_late extends tic_cal_test;
  localparam bit [31:0] LateGains = 32'h000B_0606;
  localparam bit [31:0] RampGains = 32'h0009_0101;

  bit [31:0] og_gain;
  tic_window older;  // the run before previous
  tic_window previous;
  bit previous_late;
  longint restart;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("loop_commit_late", vif, seed);
    watchdog_cycles = 2000000;
  endfunction

  task start_plane(bit [31:0] gains);
    og_gain  = gains;
    older    = null;
    previous = null;
    restart  = 0;
    hw_reset();
    wr(ADDR_ACQ_SETTLED, 255);
    wr(ADDR_OG_GAIN, gains);
    set_est(1, 12, 13);
  endtask

  // A run with loop count n before it is late once both loop shifts reach 4
  function bit late_run(int n);
    int level = $clog2(n + 2) - 1;
    int ramp = int'(og_gain[19:16]);
    int lowest = (level < ramp) ? level : ramp;
    int offset_shift = (int'(og_gain[3:0]) > lowest) ? int'(og_gain[3:0]) : lowest;
    int gain_shift = (int'(og_gain[11:8]) > lowest) ? int'(og_gain[11:8]) : lowest;
    return offset_shift >= 4 && gain_shift >= 4;
  endfunction

  // Next window of the running mode on which the loops ran, with the expected write-backs
  task next_run(output tic_window w, output int count, output bit presented);
    bit late;
    w = null;
    for (int i = 0; i < 64 && w == null; i++) begin
      wait_decisions(1);
      if (sb.model.last_decision.loops_ran[0] || sb.model.last_decision.loops_ran[1])
        w = sb.model.last_decision;
    end
    check(w != null, "the loops run within 64 windows");
    if (w == null) return;
    count = sb.model.loop_count[w.mode][0] - 1;
    late = late_run(count);
    presented = !late || (previous != null && previous_late && previous.mode == w.mode &&
                          w.first == previous.last + 1 && older != null &&
                          older.mode == w.mode && previous.first == older.last + 1 &&
                          older.first >= restart);
    older = previous;
    previous = w;
    previous_late = late;
  endtask

  // STATUS between the decision and the event, and 20 edges after the event
  task check_commit(tic_window w, int count, bit presented, int bank, string tag);
    bit [31:0] earlier;
    bit [31:0] later;
    longint k = w.last + EVENT_EDGE;
    string what = presented ? "a commit" : "no commit";
    rd(ADDR_STATUS, earlier);
    check(last_apb_slot() < k - 4, $sformatf("%s: STATUS read before the event", tag));
    rd_at(ADDR_STATUS, slot_edge(k + 20), later);
    check(w.presented == presented, $sformatf(
          "%s: the model presents write-backs %0b for run %0d, expected %0b",
          tag,
          w.presented,
          count,
          presented
          ));
    check(later[10:8] == 3 && (later[6:5] != earlier[6:5]) == presented, $sformatf(
          "%s: run %0d on window %0d..%0d, STATUS %03h before and %03h at E + CAL_EVENT + 20, %s expected",
          tag,
          count,
          w.first,
          w.last,
          earlier[10:0],
          later[10:0],
          what
          ));
    if (bank >= 0)
      check(int'(later[6:5]) == bank, $sformatf("%s: BANK %0d, expected %0d", tag, later[6:5], bank
            ));
    note($sformatf("%s: run %0d, STATUS %03h at E + CAL_EVENT + 20", tag, count, later[10:0]));
  endtask

  task run_and_check(string tag, bit want, int bank = -1);
    tic_window w;
    int count;
    bit presented;
    next_run(w, count, presented);
    if (w == null) return;
    check(presented == want, $sformatf(
          "%s: run %0d is %0s",
          tag,
          count,
          want ? "early or takes a window" : "late with nothing waiting"
          ));
    check_commit(w, count, presented, bank, tag);
  endtask

  task restart_by_switch(int target);
    longint switch_slot;
    switch_now(1'(target), identity_map(), switch_slot);
    restart = switch_slot;
    note($sformatf("mode %0d from slot %0d", target, switch_slot));
  endtask

  virtual task body();
    tic_window w;
    int count;
    bit presented;

    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.add_tone(0, 1500.0, 0.11, 0.3);
    env.fe.add_tone(1, 1400.0, 0.11, 1.1);
    env.fe.noise_rms = 1.0;
    env.traffic.sync_period = 0;

    // Late from the first run
    start_plane(LateGains);
    run_and_check("first window", 0, 0);
    run_and_check("second window", 0);
    run_and_check("third window", 1);

    // Calibration reset
    wr(ADDR_CTRL, 32'h2);
    model_sync();
    for (int i = 0; i < 400 && sb.model.cal_pending; i++) begin
      @(vif.drv_cb);
      model_sync();
    end
    check(!sb.model.cal_pending, "calibration reset taken");
    restart = sb.model.event_strobe_slot;
    run_and_check("after the calibration reset", 0);
    run_and_check("second window after the calibration reset", 0);
    run_and_check("third window after the calibration reset", 1);

    // Mode switches, into a mode whose loops have not run and back to one whose loops have
    restart_by_switch(1);
    run_and_check("dual-input mode", 0);
    run_and_check("second window in dual-input mode", 0);
    run_and_check("third window in dual-input mode", 1);
    restart_by_switch(0);
    run_and_check("back in single-input mode", 0);
    run_and_check("second window back in single-input mode", 0);
    run_and_check("third window back in single-input mode", 1);

    // Ramp into late runs, checked from the last early run to the first run that takes a window
    start_plane(RampGains);
    do begin
      next_run(w, count, presented);
    end while (w != null && !late_run(
        count + 2
    ) && count < 64);
    run_and_check("last early run of the ramp", 1);
    run_and_check("first late run of the ramp", 0);
    run_and_check("first late run that takes a window", 1);
    read_plane_status();
  endtask
endclass

// FACTORY
function automatic tic_test schedule_test_for(string name, virtual tic_tb_if vif,
                                              longint unsigned seed);
  case (name)
    "acq_passes_window": begin
      tic_test_acq_passes_window t = new(vif, seed);
      return t;
    end
    "loop_commit_late": begin
      tic_test_loop_commit_late t = new(vif, seed);
      return t;
    end
    default: return null;
  endcase
endfunction
