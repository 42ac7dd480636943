// RESET PINS
// Checks every pin that the Reset section fixes while rst_ni is low, in the two release cycles and
// on the first edges of slot 0, straight from the pins and without the model.
class tic_reset_probe extends tic_pin_listener;
  longint   release_at;  // first edge with rst_ni sampled high after a reset
  longint   resets;
  longint   checked;
  longint   failed;
  local bit in_reset;

  function new();
    release_at = -1;
    resets = 0;
    checked = 0;
    failed = 0;
    in_reset = 0;
  endfunction

  local function void expect_pin(longint e, bit condition, string text);
    checked++;
    if (condition) return;
    failed++;
    if (failed <= 10) $display("[RESET] edge %0d: %s", e, text);
  endfunction

  local function bit codes_reset(pin_sample_t sample);
    for (int p = 0; p < LANES; p++) if (sample.trim_code[p] !== 7'd64) return 0;
    return 1;
  endfunction

  virtual function void observe(pin_sample_t sample);
    longint e = sample.edge_count;
    bit quiet;
    // The reset from time zero is left out, because flops whose random initial value already
    // holds their reset input low see no falling edge and only reset at the first clock edge.
    if (sample.rst_ni === 1'b0) begin
      if (!in_reset) resets++;
      in_reset = 1;
      if (release_at < 0) return;
      quiet = 1;
    end else if (sample.rst_ni === 1'b1) begin
      // a pulse between two edges is never sampled low
      if (!in_reset && sample.rst_fell === 1'b1) resets++;
      if (in_reset || sample.rst_fell === 1'b1) release_at = e;
      in_reset = 0;
      if (release_at < 0) return;
      quiet = e <= release_at + 2;
    end else return;

    // in reset and the release cycles, slot 0 included for pready
    if (quiet) begin
      expect_pin(e, sample.pready === 1'b0, "pready_o not low");
      expect_pin(e, sample.tvalid === 1'b0, "TVALID not low");
      expect_pin(e, sample.trim_update === 1'b0, "trim_update_o not low");
      expect_pin(e, sample.irq === 1'b0, "irq_o not low");
      expect_pin(e, codes_reset(sample), "trim_code_o not 64 on every lane");
      return;
    end

    // slots before slot 0 give no beat, and the reset codes go out with strobe slot 0
    if (e <= release_at + 16) expect_pin(e, sample.tvalid === 1'b0, "TVALID before slot 0's beat");
    if (e == release_at + 3) begin
      expect_pin(e, sample.trim_update === 1'b1, "no strobe of the reset codes at edge r + 3");
      expect_pin(e, codes_reset(sample), "reset strobe without code 64 on every lane");
    end
  endfunction
endclass

// RELEASE TEST BASE
class tic_release_test extends tic_cal_test;
  tic_reset_probe reset_probe;

  function new(string test_name, virtual tic_tb_if vif, longint unsigned seed);
    super.new(test_name, vif, seed);
  endfunction

  function longint slot0();
    return sb.model.slot0_edge;
  endfunction

  // Nothing pending or busy and three free banks
  task settle_ring(int limit = 400);
    model_sync();
    for (int i = 0; i < limit; i++) begin
      if (!sb.model.event_busy && !sb.model.cal_pending && !sb.model.apply_pending &&
          !sb.model.switch_pending && sb.model.switch_done_slots.size() == 0 &&
          sb.model.free_count(
              slot_now()
          ) == 3 && slot_now() - sb.model.commits[$].slot > HOLD_SLOTS)
        break;
      @(vif.drv_cb);
      model_sync();
    end
    check(!sb.model.event_busy && !sb.model.cal_pending && sb.model.free_count(slot_now()) == 3,
          "ring settles with nothing pending");
  endtask

  function int commit_at(longint n);
    foreach (sb.model.commits[i]) if (sb.model.commits[i].slot == n) return i;
    return -1;
  endfunction

  // Every coefficient, code and step of the running mode
  task read_context(output int value[5][LANES]);
    bit [31:0] data;
    int base[5] = '{BASE_OFFSET, BASE_GAIN, BASE_SKEW, BASE_TRIM_CODE, BASE_TRIM_STEP};
    int width[5] = '{12, 16, 16, 7, 16};
    for (int f = 0; f < 5; f++)
      for (int l = 0; l < LANES; l++) begin
        rd(base[f] + 4 * l, data);
        value[f][l] = (f < 3) ? sign_extend(data, width[f]) : int'(data);
      end
  endtask

  task check_context(int want[5][LANES], string tag);
    int seen[5][LANES];
    string field[5] = '{"OFFSET", "GAIN", "SKEW", "TRIM_CODE", "TRIM_STEP"};
    int wrong = 0;
    read_context(seen);
    for (int f = 0; f < 5; f++)
      for (int l = 0; l < LANES; l++)
        if (seen[f][l] != want[f][l]) begin
          wrong++;
          if (wrong <= 8)
            $display(
                "[%s] %s: %s[%0d] reads %0d, expected %0d",
                name,
                tag,
                field[f],
                l,
                seen[f][l],
                want[f][l]
            );
        end
    check(wrong == 0, $sformatf("%s: %0d context words differ", tag, wrong));
  endtask

  function void cleared_context(output int want[5][LANES]);
    for (int l = 0; l < LANES; l++) begin
      for (int f = 0; f < 3; f++) want[f][l] = 0;
      want[3][l] = CODE_RESET;
      want[4][l] = STEP_RESET_VALUE;
    end
  endfunction

  // Staging of every lane with nonzero values, returned as written
  task stage_all(output int offset[LANES], output int gain[LANES], output int skew[LANES]);
    for (int l = 0; l < LANES; l++) begin
      offset[l] = rng.range(-700, 700);
      gain[l]   = rng.range(-7000, 7000);
      skew[l]   = rng.range(-20000, 20000);
      if (offset[l] == 0) offset[l] = 1;
      stage_channel(l, offset[l], gain[l], skew[l]);
    end
  endtask

  // Reset whose first APB access has its setup phase in the first cycle after rst_ni rises
  task reset_with_access(int cycles, bit write_op, int addr, bit [31:0] wdata,
                         output logic [31:0] rdata, output bit err);
    longint r;
    real idle = env.apb.idle_chance;
    env.apb.idle_chance = 0.0;
    @(negedge vif.clk);
    vif.rst_ni = 1'b0;
    env.fe.settle = int'(SETTLE_RESET);
    repeat (cycles) @(vif.drv_cb);
    fork
      begin
        if (write_op) env.apb.write(16'(addr), wdata, err);
        else env.apb.read(16'(addr), rdata, err);
      end
      begin
        @(vif.drv_cb);
        @(negedge vif.clk);
        vif.rst_ni = 1'b1;
      end
    join
    model_sync();
    r = slot0() - 2;
    check(!err && !env.apb.last_aborted, $sformatf(
          "access 0x%04h in the first cycle after reset completes without error", addr));
    check(env.apb.last_edge == r + 3 && r == reset_probe.release_at, $sformatf(
          "first access completes at edge r + 3 (r = %0d, probe %0d, completed %0d)",
          r,
          reset_probe.release_at,
          env.apb.last_edge
          ));
    env.apb.idle_chance = idle;
  endtask

  // Reset asserted in the access phase of a write, which must never complete
  task reset_in_transfer(int cycles, int addr, bit [31:0] wdata);
    bit  err;
    real idle = env.apb.idle_chance;
    env.apb.idle_chance = 0.0;
    fork
      env.apb.write(16'(addr), wdata, err);
      begin
        @(vif.drv_cb);
        @(vif.drv_cb);
        @(negedge vif.clk);
        vif.rst_ni = 1'b0;
        env.fe.settle = int'(SETTLE_RESET);
      end
    join
    check(env.apb.last_aborted, $sformatf(
          "write of 0x%04h cut by the reset in its access phase", addr));
    repeat (cycles) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_ni   = 1'b1;
    release_edge = vif.edge_count;
    wait_edge(release_edge + 3);
    model_sync();
    env.apb.idle_chance = idle;
  endtask
endclass

// HARDWARE RESET UNDER CALIBRATION
// The calibration plane runs with acquisition and tracking events when a hardware reset arrives at
// a decision, during write-backs, at an event request, between a strobe and its landing, or at
// random. The first access after the release is an action register or a read, and a reset can cut
// an APB write in its access phase.
class tic_test_release_reset extends tic_release_test;
  int iterations;

  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name = "release_reset");
    super.new(test_name, vif, seed);
    watchdog_cycles = 600000;
    iterations = 12;
  endfunction

  task start_plane();
    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ACQ_PASSES, 2);
    set_est(1, 6, 7);
  endtask

  // Last slot of the window being collected, far enough ahead for the given offset
  function longint window_ahead(longint offset);
    longint last = sb.model.window.last;
    if (slot_edge(last + offset) - edge_now() < 8)
      last += longint'(1) << sb.model.window.cfg.window_log2;
    return last;
  endfunction

  // Go to the point of the schedule named by kind and return what was there
  task reach_point(int kind, output string where);
    longint base;
    case (kind)
      0: begin
        base = window_ahead(DECIDE_EDGE + 2);
        wait_edge(slot_edge(base + DECIDE_EDGE + longint'(rng.range(-2, 2))));
        where = "at a decision";
      end
      1: begin
        base = window_ahead(WRITE_EDGE + 3 * LANES);
        wait_edge(slot_edge(base + WRITE_EDGE + longint'(rng.range(0, 3 * LANES - 1))));
        where = "during write-backs";
      end
      2: begin
        base = window_ahead(EVENT_EDGE + 4);
        wait_edge(slot_edge(base + EVENT_EDGE + longint'(rng.range(0, 4))));
        where = "at an event request";
      end
      3: begin
        bit found = 0;
        for (int i = 0; i < 12000 && !found; i++) begin
          @(vif.drv_cb);
          model_sync();
          found = sb.model.event_busy && sb.model.event_strobed && !sb.model.event_cal &&
              sb.model.event_land_slot > slot_now() + 1;
        end
        where = found ? "between a strobe and its landing" : "after 12000 slots without an event";
        if (found) wait_slots(rng.range(0, int'(sb.model.event_land_slot - slot_now() - 2)));
      end
      default: begin
        wait_slots(rng.range(1, 700));
        where = "at random";
      end
    endcase
  endtask

  // Registers that every reset returns, read before the first window decision
  task check_reset_state(string tag);
    bit [31:0] data;
    rd(ADDR_EST_STATUS, data);
    check(data[11:0] == 0 && data[31:16] == 0, $sformatf(
          "%s: EST_STATUS %08h, SETTLE with no pass and no clamp", tag, data));
    rd(ADDR_OG_COUNT, data);
    check(data == 0, $sformatf("%s: OG_COUNT %08h", tag, data));
    rd(ADDR_QUAL_COUNT, data);
    check(data == 0, $sformatf("%s: QUAL_COUNT %08h", tag, data));
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_TRIM_CODE + 4 * l, data);
      check(data == 64, $sformatf("%s: TRIM_CODE[%0d] %0d", tag, l, data));
      rd(BASE_SKEW + 4 * l, data);
      check(data == 0, $sformatf("%s: SKEW[%0d] %0d", tag, l, int'(data)));
    end
  endtask

  // Flagged beats of slots 0 to 15
  function int early_flags();
    return flags.flagged_between(slot_edge(PIPE_LATENCY), slot_edge(15 + PIPE_LATENCY));
  endfunction

  task one_reset(int iteration);
    string where;
    int kind = rng.range(0, 4);
    int style = rng.range(0, 2);
    int cycles = rng.range(1, 5);
    int action = rng.range(0, 6);
    bit [31:0] data;
    logic [31:0] rdata;
    bit err;
    int want_flags;
    longint after[$];
    string tag;

    start_plane();
    if (rng.chance(0.4)) switch_mode_now(1);
    wait_decisions(rng.range(2, 8));
    reach_point(kind, where);
    model_sync();
    tag = $sformatf("reset %0d %s (%0d cycles)", iteration, where, cycles);
    note($sformatf(
         "%s, state %0d, event busy %0d, %0d automatic events so far",
         tag,
         sb.model.seq[sb.model.mode][0].state,
         sb.model.event_busy,
         sb.model.auto_accepted
         ));
    flags.clear();
    case (style)
      0: begin
        hw_reset(cycles);
        want_flags = int'(SETTLE_RESET) + 2;
      end
      1: begin
        int addr[3] = '{ADDR_IRQ_ENABLE, ADDR_MODE, ADDR_APPLY};
        bit [31:0] value[3] = '{32'hFF, 32'h1, 32'h3};
        int pick = rng.range(0, 2);
        reset_in_transfer(cycles, addr[pick], value[pick]);
        want_flags = int'(SETTLE_RESET) + 2;
        rd_expect(ADDR_IRQ_ENABLE, 0);
        rd_expect(ADDR_MODE, 0);
        rd(ADDR_STATUS, data);
        check(data[2:0] == 0, $sformatf("%s: STATUS %08h, the cut write left nothing", tag, data));
      end
      default: begin
        case (action)
          0: reset_with_access(cycles, 1, ADDR_MODE, 32'h1, rdata, err);
          1: reset_with_access(cycles, 1, ADDR_APPLY, 32'h3, rdata, err);
          2: reset_with_access(cycles, 1, ADDR_CTRL, 32'h3, rdata, err);
          3: reset_with_access(cycles, 1, ADDR_CAPTURE_CTRL, 32'h1, rdata, err);
          4: reset_with_access(cycles, 1, ADDR_TRIM_MOVE, 32'h1, rdata, err);
          5: reset_with_access(cycles, 1, ADDR_MODE, 32'h3, rdata, err);
          default: reset_with_access(cycles, 0, ADDR_ID, 32'h0, rdata, err);
        endcase
        tag = $sformatf("%s, first access %0d", tag, action);
        // a switch or calibration reset on slot 2 strobes again and flags up to slot 3 + S
        want_flags = (action == 0 || action == 2) ? int'(SETTLE_RESET) + 4 : int'(SETTLE_RESET) + 2;
        case (action)
          0: begin
            env.fe.set_mode(1'b1, identity_map());
            rd(ADDR_STATUS, data);
            check(data[0] && !data[1], $sformatf("%s: STATUS %08h, dual-input mode", tag, data));
          end
          1: begin
            rd(ADDR_STATUS, data);
            check(data[6:5] == 1 && !data[2], $sformatf("%s: STATUS %08h, bank 1", tag, data));
          end
          2: rd_expect(ADDR_CTRL, 1);
          3: rd_expect(ADDR_CAPTURE_CTRL, 1, 32'h101);
          4: begin
            rd(ADDR_ERR, data);
            check(data[ERR_MOVE_REFUSED], $sformatf("%s: ERR %08h, move refused", tag, data));
          end
          5: begin
            rd(ADDR_STATUS, data);
            check(data[1], $sformatf("%s: STATUS %08h, switch waits for a sync", tag, data));
          end
          default:
          check(rdata == {16'h5443, 8'(LANES), 8'h10}, $sformatf("%s: ID %08h", tag, rdata));
        endcase
      end
    endcase

    // strobes from slot 0 on, because an event strobed before the reset can show one edge later
    after = flags.strobe_edges.find(edge_seen) with (edge_seen >= slot0());
    if (style == 2 && (action == 0 || action == 2))
      check(after.size() == 2 && after[1] == slot_edge(3), $sformatf(
            "%s: second strobe on slot 2", tag));
    if (style != 2 || action != 0) env.fe.set_mode(1'b0, identity_map());
    check(after.size() >= 1 && after[0] == slot_edge(1), $sformatf(
          "%s: reset codes strobed with strobe slot 0 (%0d strobes, first at edge %0d, slot 0 at %0d)",
          tag,
          after.size(),
          (after.size() > 0) ? after[0] : -1,
          slot0()
          ));
    check_reset_state(tag);
    wait_slot(16 + PIPE_LATENCY);
    check(early_flags() == want_flags, $sformatf(
          "%s: %0d of slots 0 to 15 flagged, expected %0d", tag, early_flags(), want_flags));
    if (style == 2 && action == 5) env.traffic.sync_at(slot_edge(slot_now() + 4));
    read_plane_status();
    freeze(0);
  endtask

  virtual task body();
    reset_probe = new();
    env.mon.add_listener(reset_probe);
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    for (int i = 0; i < iterations; i++) one_reset(i);
    start_plane();
    wait_decisions(4);
    read_plane_status();
    model_sync();
    note($sformatf(
         "%0d resets, %0d automatic events accepted, %0d write-backs stored",
         reset_probe.resets,
         sb.model.auto_accepted,
         sb.model.stored_writes
         ));
    check(reset_probe.resets >= longint'(iterations) + 1, "every reset seen by the pin probe");
    check(
        reset_probe.checked > 0 && reset_probe.failed == 0, $sformatf(
        "pins in reset and release: %0d checks, %0d failed", reset_probe.checked, reset_probe.failed
        ));
  endtask
endclass

// RESET PULSE WITH NO CLOCK EDGE
// rst_ni drops for 200 ps between two rising edges, at offsets across the clock period. The pulses
// come under full-range traffic with coefficients loaded, some with a second pulse in the release
// cycles, then during calibration runs, then with an APB access set up in the release cycles or
// in the first cycle after the block leaves reset. The first edge after a pulse is edge r.
class tic_test_reset_pulse extends tic_test_release_reset;
  realtime period;
  realtime pulse_width;
  int pulses;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new(vif, seed, "reset_pulse");
    watchdog_cycles = 600000;
    pulse_width = 200ps;
    pulses = 0;
  endfunction

  task measure_period();
    realtime start;
    @(posedge vif.clk);
    start = $realtime;
    @(posedge vif.clk);
    period = $realtime - start;
  endtask

  // Pulse starting from 5 ps after a rising edge (position 0) to ending 5 ps before the next one
  // (position 1)
  task pulse(real position, string tag, output longint r);
    int edges_inside;
    realtime offset = 5ps + position * (period - pulse_width - 10ps);
    env.pulse_reset(offset, pulse_width, r, edges_inside);
    release_edge = r;
    pulses++;
    check(edges_inside == 0, $sformatf(
          "%s: no rising edge inside the pulse at %0.3f ns after edge %0d (%0d)",
          tag,
          offset,
          r - 1,
          edges_inside
          ));
  endtask

  // Slot 0, the state every reset returns, the reset codes on strobe slot 0 and the flagged slots
  // (want_flags < 0 leaves the flags to the scoreboard)
  task check_release(string tag, longint r, int want_flags);
    longint after[$];
    wait_edge(r + 3);
    model_sync();
    check(slot0() == r + 2, $sformatf(
          "%s: slot 0 at edge r + 2 (r = %0d, slot 0 at %0d)", tag, r, slot0()));
    check_reset_state(tag);
    after = flags.strobe_edges.find(edge_seen) with (edge_seen >= slot0());
    check(after.size() >= 1 && after[0] == slot_edge(1), $sformatf(
          "%s: reset codes strobed with strobe slot 0 (%0d strobes, first at edge %0d)",
          tag,
          after.size(),
          (after.size() > 0) ? after[0] : -1
          ));
    wait_slot(16 + PIPE_LATENCY);
    if (want_flags >= 0)
      check(early_flags() == want_flags, $sformatf(
            "%s: %0d of slots 0 to 15 flagged, expected %0d", tag, early_flags(), want_flags));
  endtask

  // Coefficients on every lane, so that the stale samples would show in the output
  task load_coefficients();
    int offset[LANES];
    int gain  [LANES];
    int skew  [LANES];
    freeze(1);
    if (rng.chance(0.4)) switch_mode_now(1);
    stage_all(offset, gain, skew);
    apply_now(3'b111);
  endtask

  // FULL-RANGE TRAFFIC
  task traffic_pulses(int count);
    real position[4] = '{0.0, 0.25, 0.5, 1.0};
    env.traffic.source = TRAFFIC_PRBS;
    for (int i = 0; i < count; i++) begin
      longint r;
      bit again = rng.chance(0.3);
      real where = (i < 4) ? position[i] : rng.uniform();
      string tag = $sformatf("pulse %0d at position %0.2f of the period", pulses, where);
      env.traffic.gap_chance   = rng.chance(0.5) ? 0.05 : 0.0;
      env.traffic.valid_enable = i != count - 1;
      load_coefficients();
      wait_slots(rng.range(1, 40));
      note(tag);
      flags.clear();
      pulse(where, tag, r);

      // every slot from slot 0 on is valid, so that only the reset flags slots
      env.traffic.gap_chance   = 0.0;
      env.traffic.valid_enable = 1'b1;
      if (again) begin
        wait_slots(rng.range(0, 1));
        tag = $sformatf("%s, second pulse", tag);
        pulse(rng.uniform(), tag, r);
      end
      env.fe.set_mode(1'b0, identity_map());
      check_release(tag, r, int'(SETTLE_RESET) + 2);
      wait_slots(rng.range(100, 300));
    end
  endtask

  // CALIBRATION RUNS
  task calibration_pulses(int count);
    env.traffic.source = TRAFFIC_FRONTEND;
    for (int i = 0; i < count; i++) begin
      longint r;
      string  where;
      string  tag;
      start_plane();
      if (rng.chance(0.4)) switch_mode_now(1);
      wait_decisions(rng.range(2, 8));
      reach_point(rng.range(0, 4), where);
      model_sync();
      tag = $sformatf("pulse %0d %s", pulses, where);
      note($sformatf(
           "%s, state %0d, event busy %0d",
           tag,
           sb.model.seq[sb.model.mode][0].state,
           sb.model.event_busy
           ));
      flags.clear();
      pulse(rng.uniform(), tag, r);
      env.fe.set_mode(1'b0, identity_map());
      check_release(tag, r, int'(SETTLE_RESET) + 2);
      read_plane_status();
    end
  endtask

  // FIRST ACCESS
  // The setup phase is sampled at edge r + 1, in the release cycles, or at edge r + 2, the first
  // edge after the block leaves reset. Either transfer completes after its one wait state.
  task access_pulses(int count);
    real idle = env.apb.idle_chance;
    env.traffic.source  = TRAFFIC_PRBS;
    env.apb.idle_chance = 0.0;
    for (int i = 0; i < count; i++) begin
      longint r;
      longint setup;
      int action = (i < 6) ? i : rng.range(0, 5);
      int want_flags = int'(SETTLE_RESET) + 2;
      bit [31:0] data;
      logic [31:0] rdata;
      bit err;
      string tag;
      load_coefficients();
      wait_slots(rng.range(1, 40));
      flags.clear();
      tag = $sformatf("pulse %0d, first access %0d", pulses, action);
      pulse(rng.uniform(), tag, r);
      setup = r + longint'(rng.range(1, 2));
      if (setup == r + 2) wait_edge(r);
      case (action)
        0: env.apb.read(16'(ADDR_ID), rdata, err);
        1: env.apb.write(16'(ADDR_IRQ_ENABLE), 32'h5A, err);
        2: env.apb.write(16'(ADDR_APPLY), 32'h3, err);
        3: env.apb.write(16'(ADDR_MODE), 32'h1, err);
        4: env.apb.write(16'(ADDR_CTRL), 32'h3, err);
        default: env.apb.write(16'(ADDR_TRIM_MOVE), 32'h1, err);
      endcase
      tag = $sformatf("%s set up at edge r + %0d", tag, setup - r);
      note(tag);
      check(!err && !env.apb.last_aborted, $sformatf("%s: completes without error", tag));
      check(env.apb.last_edge == setup + 2, $sformatf(
            "%s: completes at edge %0d, r = %0d", tag, env.apb.last_edge, r));

      // a switch or a calibration reset on an early slot strobes and flags again
      case (action)
        0: check(rdata == {16'h5443, 8'(LANES), 8'h10}, $sformatf("%s: ID %08h", tag, rdata));
        1: begin
          rd_expect(ADDR_IRQ_ENABLE, 32'h5A);
          wr(ADDR_IRQ_ENABLE, 0);
        end
        2: begin
          rd(ADDR_STATUS, data);
          check(data[6:5] == 1 && !data[2], $sformatf("%s: STATUS %08h, bank 1", tag, data));
        end
        3: begin
          env.fe.set_mode(1'b1, identity_map());
          want_flags = -1;
          rd(ADDR_STATUS, data);
          check(data[0] && !data[1], $sformatf("%s: STATUS %08h, dual-input mode", tag, data));
        end
        4: begin
          want_flags = -1;
          rd_expect(ADDR_CTRL, 1);
        end
        default: begin
          rd(ADDR_ERR, data);
          check(data[ERR_MOVE_REFUSED], $sformatf("%s: ERR %08h, move refused", tag, data));
        end
      endcase
      check_release(tag, r, want_flags);
      if (action != 3) env.fe.set_mode(1'b0, identity_map());
      wait_slots(rng.range(50, 200));
    end
    env.apb.idle_chance = idle;
  endtask

  virtual task body();
    reset_probe = new();
    env.mon.add_listener(reset_probe);
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    measure_period();
    hw_reset();
    traffic_pulses(8);
    calibration_pulses(6);
    access_pulses(8);
    env.traffic.source = TRAFFIC_FRONTEND;
    start_plane();
    wait_decisions(4);
    read_plane_status();
    note($sformatf("%0d pulses, %0d resets seen by the pin probe", pulses, reset_probe.resets));
    check(reset_probe.resets == longint'(pulses) + 1, "every pulse seen by the pin probe");
    check(
        reset_probe.checked > 0 && reset_probe.failed == 0, $sformatf(
        "pins in reset and release: %0d checks, %0d failed", reset_probe.checked, reset_probe.failed
        ));
  endtask
endclass

// REQUESTS THAT MEET A CALIBRATION RESET, A SWITCH OR ONE ANOTHER
// Calibration is frozen and disabled. Directed collisions on exact slots are interleaved with
// random storms of requests under an irregular frame sync.
class tic_test_release_collide extends tic_release_test;
  int rounds;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("release_collide", vif, seed);
    watchdog_cycles = 600000;
    rounds = 4;
  endfunction

  // A sync switch to the other mode on slot take + j, while a calibration reset taken on slot
  // take waits for its landing on take + 1 + S, or on the landing slot itself. The switch cancels
  // the landing and the cleared set stays in the outgoing context.
  task cal_then_switch();
    int outgoing = sb.model.mode;
    int other = 1 - outgoing;
    longint settle = longint'(rng.range(1, 5));
    longint j = longint'(rng.range(1, int'(settle) + 1));
    int offset[LANES];
    int gain[LANES];
    int skew[LANES];
    int saved[5][LANES];
    int cleared[5][LANES];
    longint e;
    longint take;
    longint switch_slot;
    int index;
    string tag;

    // a loaded context in the other mode
    freeze(1);
    switch_mode_now(other);
    stage_all(offset, gain, skew);
    apply_now(3'b111);
    read_context(saved);
    switch_mode_now(outgoing);
    stage_all(offset, gain, skew);
    apply_now(3'b111);

    set_settle(int'(settle));
    settle_ring();
    flags.clear();
    wr(ADDR_IRQ_STATUS, 32'hFF);
    wr(ADDR_MODE, {30'b0, 1'b1, 1'(other)});
    e = edge_now() + 6;
    take = e - slot0() + 1;
    switch_slot = take + j;
    tag = $sformatf("switch on reset slot + %0d, S %0d", j, settle);
    note(tag);
    env.traffic.sync_at(slot_edge(switch_slot));
    env.fe.schedule_mode(slot_edge(switch_slot), 1'(other), identity_map());
    wr_at(ADDR_CTRL, 32'h3, e);
    wait_switch_taken(100);
    wait_slot(switch_slot + settle + 30);
    model_sync();

    index = commit_at(switch_slot);
    check(index >= 0 && sb.model.commits[index].switched, $sformatf(
          "%s: switch taken on its sync slot", tag));
    foreach (sb.model.commits[i])
      if (sb.model.commits[i].slot == take + 1 + settle)
        check(sb.model.commits[i].switched && !sb.model.commits[i].landed, $sformatf(
              "%s: no landing commit of the calibration reset", tag));
    check(flags.strobe_edges.size() == 2 && flags.strobe_edges[0] == slot_edge(take + 1
          ) && flags.strobe_edges[$] == slot_edge(switch_slot + 1), $sformatf(
          "%s: strobes of the reset and the switch only (%0d seen)", tag, flags.strobe_edges.size()
          ));
    check(longint'(flags.flagged_between(
          slot_edge(take - 1 + PIPE_LATENCY), slot_edge(switch_slot + settle + 3 + PIPE_LATENCY)
          )) == j + settle + 2, $sformatf(
          "%s: %0d frames flagged, slots %0d to %0d expected",
          tag,
          flags.flagged_between(
              slot_edge(take - 1 + PIPE_LATENCY), slot_edge(switch_slot + settle + 3 + PIPE_LATENCY)
          ),
          take,
          switch_slot + 1 + settle
          ));
    rd_expect(ADDR_IRQ_STATUS, 32'h40, 32'h40);
    check_context(saved, {tag, ", incoming context"});
    switch_mode_now(outgoing);
    cleared_context(cleared);
    check_context(cleared, {tag, ", cleared outgoing context"});
  endtask

  // A sync offset and gain apply written after a calibration reset is taken, meeting it between
  // its strobe and landing or on the landing slot, where the two merge into one commit
  task sync_apply_over_cal();
    longint settle = longint'(rng.range(3, 5));
    longint j = longint'(rng.range(3, int'(settle) + 1));
    int offset[LANES];
    int gain[LANES];
    int skew[LANES];
    int want[5][LANES];
    longint e;
    longint take;
    longint land;
    longint sync_slot;
    int index;
    bit [31:0] data;
    string tag;

    freeze(1);
    set_settle(int'(settle));
    stage_all(offset, gain, skew);
    settle_ring();
    flags.clear();
    wr(ADDR_ERR, 32'h3F);
    e = edge_now() + 6;
    take = e - slot0() + 1;
    land = take + 1 + settle;
    sync_slot = take + j;
    tag = $sformatf("sync apply on reset slot + %0d, S %0d", j, settle);
    note(tag);
    env.traffic.sync_at(slot_edge(sync_slot));
    wr_at(ADDR_CTRL, 32'h3, e);
    wr(ADDR_APPLY, 32'h103);
    check(last_apb_slot() == take + 2, $sformatf(
          "%s: apply written on slot %0d", tag, last_apb_slot()));
    wait_slot(land + 20);
    model_sync();

    index = commit_at(sync_slot);
    check(
        index >= 0 && sb.model.commits[index].applied == 3'b011 &&
            sb.model.commits[index].landed == (sync_slot == land),
        $sformatf("%s: apply committed on the sync slot", tag));
    index = commit_at(land);
    check(index >= 0 && sb.model.commits[index].landed, $sformatf(
          "%s: landing on slot %0d", tag, land));
    check(longint'(flags.flagged_between(
          slot_edge(take - 1 + PIPE_LATENCY), slot_edge(land + 2 + PIPE_LATENCY))) == settle + 2,
          $sformatf("%s: slots %0d to %0d flagged", tag, take, land));
    rd(ADDR_ERR, data);
    check(!data[ERR_APPLY_REFUSED], $sformatf("%s: ERR %08h, apply accepted", tag, data));
    for (int l = 0; l < LANES; l++) begin
      want[0][l] = offset[l];
      want[1][l] = gain[l];
      want[2][l] = 0;
      want[3][l] = CODE_RESET;
      want[4][l] = STEP_RESET_VALUE;
    end
    check_context(want, tag);
  endtask

  // A second calibration reset while the first is busy cancels the first landing. One written
  // after the first landing is a reset of its own.
  task double_cal();
    longint settle = longint'(rng.range(2, 5));
    longint e1;
    longint e2;
    longint take1;
    longint take2;
    longint land1;
    longint land2;
    longint want_count;
    int want[5][LANES];
    int count;
    string tag;

    freeze(1);
    set_settle(int'(settle));
    settle_ring();
    flags.clear();
    e1 = edge_now() + 6;
    take1 = e1 - slot0() + 1;
    land1 = take1 + 1 + settle;
    wr_at(ADDR_CTRL, 32'h3, e1);
    if (rng.chance(0.4)) wr(ADDR_CTRL, 32'h3);
    else wr_at(ADDR_CTRL, 32'h3, slot_edge(take1 + longint'(rng.range(4, int'(settle) + 3))));
    e2 = env.apb.last_edge;
    take2 = e2 - slot0() + 1;
    land2 = take2 + 1 + settle;
    tag = $sformatf("second reset on slot %0d, first on %0d landing on %0d", take2, take1, land1);
    note(tag);
    wait_slot(land2 + 20);
    model_sync();

    check(flags.strobe_edges.size() == 2 && flags.strobe_edges[0] == slot_edge(take1 + 1
          ) && flags.strobe_edges[$] == slot_edge(take2 + 1), $sformatf(
          "%s: strobes on both reset slots", tag));
    check((commit_at(land1) >= 0) == (take2 > land1), $sformatf(
          "%s: first landing %s", tag, (take2 > land1) ? "made" : "cancelled"));
    check(commit_at(land2) >= 0 && sb.model.commits[commit_at(land2)].landed, $sformatf(
          "%s: second landing on slot %0d", tag, land2));
    // the flagged slots are the union of take1 to land1 and take2 to land2
    count = flags.flagged_between(slot_edge(take1 - 1 + PIPE_LATENCY),
                                  slot_edge(land2 + 2 + PIPE_LATENCY));
    want_count = (take2 <= land1 + 1) ? land2 - take1 + 1 : land1 - take1 + land2 - take2 + 2;
    check(longint'(count) == want_count, $sformatf(
          "%s: %0d frames flagged, %0d expected", tag, count, want_count));
    cleared_context(want);
    check_context(want, tag);
  endtask

  // Two commits within 12 slots leave one free bank, so a calibration reset waits. A software move
  // accepted meanwhile is cancelled without a strobe and without MOVE_REFUSED.
  task move_while_cal_waits();
    int moved[$];
    longint first;
    longint sync_slot;
    longint cal_slot;
    longint move_slot;
    bit [31:0] data;
    string tag;

    freeze(1);
    set_settle(rng.range(1, 5));
    stage_move(moved);
    settle_ring();
    flags.clear();
    wr(ADDR_ERR, 32'h3F);
    wr(ADDR_APPLY, 32'h001);
    first = last_apb_slot() + 1;
    sync_slot = first + 4;
    env.traffic.sync_at(slot_edge(sync_slot));
    wr(ADDR_APPLY, 32'h102);
    wr(ADDR_CTRL, 32'h3);
    cal_slot = last_apb_slot() + 1;
    wr(ADDR_TRIM_MOVE, 32'h1);
    move_slot = last_apb_slot();
    tag = $sformatf("move on slot %0d, reset waiting from %0d", move_slot, cal_slot);
    note(tag);
    check(cal_slot > sync_slot && move_slot < first + HOLD_SLOTS, $sformatf(
          "%s: both before slot %0d, where two banks are free again", tag, first + HOLD_SLOTS));
    wait_slot(first + HOLD_SLOTS + 1 + sb.model.settle + 20);
    model_sync();

    check(commit_at(first) >= 0 && commit_at(sync_slot) >= 0, $sformatf(
          "%s: commits on slots %0d and %0d", tag, first, sync_slot));
    check(flags.strobe_edges.size() == 1 && flags.strobe_edges[0] == slot_edge(
          first + HOLD_SLOTS + 1), $sformatf(
          "%s: one strobe, the reset's on slot %0d (%0d seen)",
          tag,
          first + HOLD_SLOTS,
          flags.strobe_edges.size()
          ));
    rd(ADDR_ERR, data);
    check(!data[ERR_MOVE_REFUSED], $sformatf("%s: ERR %08h, no MOVE_REFUSED", tag, data));
    rd(ADDR_STATUS, data);
    check(!data[4] && data[3], $sformatf("%s: STATUS %08h, nothing busy", tag, data));
    foreach (moved[i]) rd_expect(BASE_TRIM_CODE + 4 * moved[i], CODE_RESET);
  endtask

  // A move whose transfer completes one slot before, on, or after the landing slot of a
  // calibration reset, or the slot after that. It is refused while the reset is busy.
  task move_after_cal();
    longint delta = longint'(rng.range(-1, 2));
    longint settle = longint'(rng.range((delta < 0) ? 4 : 3, 5));
    int moved[$];
    longint e;
    longint take;
    longint land;
    bit refused;
    bit [31:0] data;
    string tag;

    freeze(1);
    set_settle(int'(settle));
    stage_move(moved);
    settle_ring();
    flags.clear();
    wr(ADDR_ERR, 32'h3F);
    e = edge_now() + 6;
    take = e - slot0() + 1;
    land = take + 1 + settle;
    wr_at(ADDR_CTRL, 32'h3, e);
    wr_at(ADDR_TRIM_MOVE, 32'h1, slot_edge(land + delta));
    refused = delta <= 0;
    tag = $sformatf("move at landing slot + %0d, S %0d", delta, settle);
    note(tag);
    rd(ADDR_ERR, data);
    check(data[ERR_MOVE_REFUSED] == refused, $sformatf(
          "%s: MOVE_REFUSED %0d, expected %0d", tag, data[ERR_MOVE_REFUSED], refused));
    wait_event_done(200);
    wait_slot(land + PIPE_LATENCY + 4);
    check(flags.strobe_edges.size() == (refused ? 1 : 2), $sformatf(
          "%s: %0d strobes", tag, flags.strobe_edges.size()));
    if (!refused)
      check(flags.strobe_edges[$] == slot_edge(land + delta + MOVE_PREP + 1), $sformatf(
            "%s: move strobed on slot k + TRIM_PREP", tag));
    foreach (moved[i])
      rd_expect(BASE_TRIM_CODE + 4 * moved[i],
                refused ? CODE_RESET : sb.model.trim_stage[moved[i]]);
    check(longint'(flags.flagged_between(slot_edge(take - 1 + PIPE_LATENCY), slot_edge(slot_now())
          )) == settle + 2, $sformatf("%s: only the reset's frames flagged", tag));
  endtask

  // An immediate switch that waits behind a busy move refuses a second switch request and every
  // lane-map write, and is taken on the first slot with three free banks
  task switch_refusals();
    int moved[$];
    int target = 1 - sb.model.mode;
    int map_base = (target != 0) ? BASE_MAP_DUAL : BASE_MAP_SINGLE;
    int running_base = (target != 0) ? BASE_MAP_SINGLE : BASE_MAP_DUAL;
    longint settle = longint'(rng.range(1, 5));
    longint accept;
    longint land;
    bit [31:0] data;
    string tag;

    freeze(1);
    set_settle(int'(settle));
    stage_move(moved);
    settle_ring();
    wr(ADDR_ERR, 32'h3F);
    wr(ADDR_TRIM_MOVE, 32'h1);
    accept = last_apb_slot();
    land   = accept + MOVE_PREP + 1 + settle;
    wr(ADDR_MODE, {30'b0, 1'b0, 1'(target)});
    tag = $sformatf("switch to %0d behind a move landing on slot %0d", target, land);
    note(tag);
    wr(ADDR_MODE, {30'b0, 1'b1, 1'(1 - target)});
    wr(map_base + 4, 32'd1, 1'b1);
    wr(running_base + 4, 32'd1, 1'b1);
    rd(ADDR_STATUS, data);
    check(data[1] && data[4], $sformatf("%s: STATUS %08h, switch pending, move busy", tag, data));
    rd(ADDR_ERR, data);
    check(data[ERR_SWITCH_REFUSED] && !data[ERR_MOVE_REFUSED], $sformatf(
          "%s: ERR %08h, second request refused", tag, data));
    wait_switch_taken(200);
    env.fe.set_mode(1'(target), identity_map());
    check(sb.model.commits[$].slot == land + HOLD_SLOTS, $sformatf(
          "%s: taken on slot %0d, expected %0d", tag, sb.model.commits[$].slot, land + HOLD_SLOTS));
    rd_expect(BASE_MAP_SINGLE + 4, 1);
    rd_expect(BASE_MAP_DUAL + 4, 1);
    foreach (moved[i]) peek(BASE_TRIM_CODE + 4 * moved[i]);
  endtask

  // A switch to the running mode keeps the context, strobes its codes and flags S + 2 frames
  task switch_to_running();
    int mode = sb.model.mode;
    longint settle = longint'(rng.range(1, 5));
    int saved[5][LANES];
    bit at_sync = rng.chance(0.5);
    string kind;
    longint f;
    int count;
    string tag;

    freeze(1);
    set_settle(int'(settle));
    settle_ring();
    read_context(saved);
    flags.clear();
    wr(ADDR_IRQ_STATUS, 32'hFF);
    if (at_sync) begin
      sync_in(12, f);
      wr(ADDR_MODE, {30'b0, 1'b1, 1'(mode)});
    end else wr(ADDR_MODE, {30'b0, 1'b0, 1'(mode)});
    wait_switch_taken(100);
    if (!at_sync) f = sb.model.commits[$].slot;
    kind = "immediate";
    if (at_sync) kind = "sync";
    tag = $sformatf("%s switch to the running mode %0d on slot %0d, S %0d", kind, mode, f, settle);
    note(tag);
    wait_slot(f + settle + 30);
    check(flags.strobe_edges.size() == 1 && flags.strobe_edges[0] == slot_edge(f + 1), $sformatf(
          "%s: one strobe", tag));
    if (flags.strobe_codes.size() == 1)
      for (int l = 0; l < LANES; l++)
        check(flags.strobe_codes[0][l] == 7'(saved[3][l]), $sformatf(
              "%s: lane %0d strobes code %0d", tag, l, saved[3][l]));
    count = flags.flagged_between(slot_edge(f - 2 + PIPE_LATENCY),
                                  slot_edge(f + settle + 3 + PIPE_LATENCY));
    check(longint'(count) == settle + 2, $sformatf(
          "%s: %0d frames flagged, slots f to f + 1 + S expected", tag, count));
    rd_expect(ADDR_IRQ_STATUS, 32'h40, 32'h40);
    check_context(saved, tag);
  endtask

  // RANDOM STORM
  task storm(int steps);
    int lanes[$];
    env.traffic.sync_period = longint'(rng.range(20, 60));
    env.traffic.sync_phase  = longint'(rng.range(0, 19));
    for (int i = 0; i < steps; i++) begin
      model_sync();
      case (rng.range(
          0, 16
      ))
        0, 1: stage_random(rng.range(1, 4), 1, 700, 7000);
        2, 3: wr(ADDR_APPLY, {23'b0, rng.chance(0.5), 5'b0, 3'(rng.range(1, 7))});
        4: wr(ADDR_MODE, {30'b0, rng.chance(0.5), rng.chance(0.5)});
        5: begin
          stage_trim_codes(rng.range(1, 3), LANES - 1, 40, 90, lanes);
          wr(ADDR_TRIM_MOVE, 32'h1);
        end
        6: wr(ADDR_CTRL, {30'b0, rng.chance(0.5), 1'b1});
        7:
        if (rng.chance(0.3)) begin
          freeze(0);
          wr(ADDR_APPLY, {23'b0, rng.chance(0.5), 5'b0, 3'(rng.range(1, 7))});
          freeze(1);
        end
        8: env.traffic.sync_at(slot_edge(slot_now() + longint'(rng.range(2, 16))));
        9: wr(BASE_TRIM_STEP + 4 * rng.range(0, LANES - 1), 32'(rng.range(1888, 3000)));
        10: begin
          if (!sb.model.event_busy && !sb.model.cal_pending && !sb.model.switch_pending)
            set_settle(rng.range(1, 5));
        end
        11: read_status_block();
        12: read_working_set(2);
        13: begin
          wr(ADDR_ERR, 32'h3F);
          wr(ADDR_IRQ_STATUS, 32'hFF);
        end
        14: wr(ADDR_CAPTURE_CTRL, {29'b0, rng.chance(0.5), rng.chance(0.5), 1'b1});
        15:
        if (rng.chance(0.2)) begin
          hw_reset(rng.range(1, 5));
          env.fe.set_mode(1'b0, identity_map());
          freeze(1);
        end
        default: wait_slots(rng.range(0, 12));
      endcase
    end

    // every request is taken while the sync keeps coming
    model_sync();
    for (int i = 0; i < 3000; i++) begin
      if (!sb.model.apply_pending && !sb.model.switch_pending && !sb.model.event_busy &&
          !sb.model.cal_pending)
        break;
      @(vif.drv_cb);
      model_sync();
    end
    check(
        !sb.model.apply_pending && !sb.model.switch_pending && !sb.model.event_busy &&
            !sb.model.cal_pending,
        "every request of the storm taken within 3000 slots");
    env.traffic.sync_period = 0;
    freeze(1);
    read_status_block();
    read_working_set(LANES);
  endtask

  virtual task body();
    int order[7];
    default_traffic();
    env.traffic.sync_period = 0;
    env.traffic.gap_chance = 0.0;
    env.apb.idle_chance = 0.0;
    hw_reset();
    freeze(1);
    for (int round = 0; round < rounds; round++) begin
      foreach (order[i]) order[i] = i;
      for (int i = 6; i > 0; i--) begin
        int j = rng.range(0, i);
        int t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
      foreach (order[i]) begin
        case (order[i])
          0: cal_then_switch();
          1: sync_apply_over_cal();
          2: double_cal();
          3: move_while_cal_waits();
          4: move_after_cal();
          5: switch_refusals();
          default: switch_to_running();
        endcase
        wr(ADDR_ERR, 32'h3F);
      end
      storm(120);
    end
    read_status_block();
  endtask
endclass

function automatic tic_test release_test_for(string name, virtual tic_tb_if vif,
                                             longint unsigned seed);
  case (name)
    "release_reset": begin
      tic_test_release_reset t = new(vif, seed);
      return t;
    end
    "reset_pulse": begin
      tic_test_reset_pulse t = new(vif, seed);
      return t;
    end
    "release_collide": begin
      tic_test_release_collide t = new(vif, seed);
      return t;
    end
    default: return null;
  endcase
endfunction
