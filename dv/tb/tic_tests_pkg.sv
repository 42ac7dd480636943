package tic_tests_pkg;
  import tic_pkg::*;
  import tic_env_pkg::*;
  import tic_model_pkg::*;

  // OUTPUT PROBES

  // Checks that every valid beat equals 16 x of the input frame latency edges earlier, lane for
  // lane through the identity map. Used where every coefficient is zero.
  class tic_pass_probe extends tic_pin_listener;
    int latency;
    bit enable;
    bit skip_flagged;
    longint compared;
    longint failed;
    longint first_edge;
    local bit in_valid[longint];
    local adc_t [LANES-1:0] in_sample[longint];

    function new();
      latency = 15;
      enable = 0;
      skip_flagged = 0;
      compared = 0;
      failed = 0;
      first_edge = -1;
    endfunction

    virtual function void observe(pin_sample_t sample);
      longint e = sample.edge_count;
      longint source_edge = e - longint'(latency);
      in_valid[e]  = sample.in_valid === 1'b1;
      in_sample[e] = sample.in_sample;
      if (in_valid.exists(e - 64)) begin
        in_valid.delete(e - 64);
        in_sample.delete(e - 64);
      end
      if (!enable || sample.rst_ni !== 1'b1 || sample.tvalid !== 1'b1) return;
      if (skip_flagged && sample.tuser[LANES+:GROUPS] != '0) return;
      if (!in_valid.exists(source_edge)) return;
      compared++;
      if (first_edge < 0) first_edge = e;
      if (!in_valid[source_edge]) begin
        failed++;
        if (failed <= 10) $display("[PASS] edge %0d: valid beat for an invalid input slot", e);
        return;
      end
      for (int l = 0; l < LANES; l++) begin
        logic signed [15:0] want = 16'(in_sample[source_edge][l]) <<< 4;
        if (sample.tdata[l*16+:16] !== want) begin
          failed++;
          if (failed <= 10)
            $display(
                "[PASS] edge %0d lane %0d: beat %0h, 16 x of the input %0h",
                e,
                l,
                sample.tdata[l*16+:16],
                want
            );
          break;
        end
      end
    endfunction
  endclass

  // Measures the edges from the first valid input slot after arming to the first valid beat
  class tic_latency_probe extends tic_pin_listener;
    bit armed;
    longint in_edge;
    longint out_edge;
    longint latency;

    function new();
      armed   = 0;
      latency = -1;
    endfunction

    function void arm();
      armed = 1;
      in_edge = -1;
      out_edge = -1;
      latency = -1;
    endfunction

    virtual function void observe(pin_sample_t sample);
      if (!armed || sample.rst_ni !== 1'b1) return;
      if (in_edge < 0 && sample.in_valid === 1'b1) in_edge = sample.edge_count;
      else if (in_edge >= 0 && sample.tvalid === 1'b1) begin
        out_edge = sample.edge_count;
        latency = out_edge - in_edge;
        armed = 0;
      end
    endfunction
  endclass

  // Counts valid beats and discontinuity flags, and records the edges of trim strobes
  class tic_flag_probe extends tic_pin_listener;
    longint valid_beats;
    longint flagged_beats;
    longint flagged_edges[$];
    longint strobe_edges[$];
    trim_code_t [LANES-1:0] strobe_codes[$];

    function new();
      clear();
    endfunction

    function void clear();
      valid_beats   = 0;
      flagged_beats = 0;
      flagged_edges.delete();
      strobe_edges.delete();
      strobe_codes.delete();
    endfunction

    virtual function void observe(pin_sample_t sample);
      if (sample.rst_ni !== 1'b1) return;
      if (sample.trim_update === 1'b1) begin
        strobe_edges.push_back(sample.edge_count);
        strobe_codes.push_back(sample.trim_code);
      end
      if (sample.tvalid !== 1'b1) return;
      valid_beats++;
      if (sample.tuser[LANES+:GROUPS] != '0) begin
        flagged_beats++;
        flagged_edges.push_back(sample.edge_count);
      end
    endfunction

    function int flagged_between(longint first, longint last);
      int count = 0;
      foreach (flagged_edges[i]) if (flagged_edges[i] >= first && flagged_edges[i] <= last) count++;
      return count;
    endfunction
  endclass

  // TEST BASE
  typedef enum {
    WAIT_APPLY,
    WAIT_SWITCH,
    WAIT_EVENT
  } model_wait_e;

  class tic_test;
    string name;
    longint unsigned seed;
    virtual tic_tb_if vif;
    tic_env env;
    tic_scoreboard sb;
    tic_rng rng;
    tic_flag_probe flags;
    int checks;
    int failures;
    longint watchdog_cycles;
    longint release_edge;

    function new(string test_name, virtual tic_tb_if bus, longint unsigned test_seed);
      name = test_name;
      vif = bus;
      seed = test_seed;
      checks = 0;
      failures = 0;
      watchdog_cycles = 200000;
    endfunction

    virtual task body();
    endtask

    task run();
      env = new(vif, seed);
      rng = new(seed, 7);
      sb = new(env.mon.mbx);
      flags = new();
      env.mon.add_listener(flags);
      env.start();
      fork
        sb.run();
        watchdog();
      join_none
      body();
      env.wait_cycles(40);
      finish();
    endtask

    task watchdog();
      repeat (int'(watchdog_cycles)) @(posedge vif.clk);
      sb.report();
      $fatal(1, "%s: watchdog after %0d cycles", name, watchdog_cycles);
    endtask

    function void check(bit condition, string text);
      checks++;
      if (!condition) begin
        failures++;
        $display("[CHECK] FAILED at edge %0d: %s", vif.edge_count, text);
      end
    endfunction

    function void note(string text);
      $display("[%s] %s", name, text);
    endfunction

    task finish();
      sb.report();
      note($sformatf("latency from the first valid slot after reset: %0d frame clocks", sb.latency
           ));
      $display("[%s] %0d explicit checks, %0d failed", name, checks, failures);
      if (sb.passed() && failures == 0 && checks > 0) $display("TEST PASSED");
      else $fatal(1, "%s failed", name);
    endtask

    // TIME AND SLOTS
    function longint edge_now();
      return vif.drv_cb.edge_count;
    endfunction

    function longint slot_edge(longint n);
      return sb.model.slot0_edge + n;
    endfunction

    function longint slot_now();
      return edge_now() - sb.model.slot0_edge;
    endfunction

    task wait_edge(longint e);
      while (edge_now() < e) @(vif.drv_cb);
    endtask

    task wait_slot(longint n);
      wait_edge(slot_edge(n));
    endtask

    task wait_slots(int count);
      env.wait_cycles(count);
    endtask

    // Let the scoreboard take the samples up to the present edge
    task model_sync();
      longint e = edge_now();
      while (sb.last_edge < e) @(negedge vif.clk);
    endtask

    // Slot of an APB transfer that completed at edge k
    function longint last_apb_slot();
      return env.apb.last_edge - sb.model.slot0_edge;
    endfunction

    // RESET
    task hw_reset(int cycles = 4);
      env.reset(cycles, release_edge);
      wait_edge(release_edge + 3);
      model_sync();
      env.fe.settle = 32'(SETTLE_RESET);
    endtask

    // APB
    task wr(int addr, bit [31:0] data, bit expect_err = 0);
      bit err;
      env.apb.write(16'(addr), data, err);
      check(err == expect_err, $sformatf(
            "write 0x%04h = 0x%08h: pslverr %0d, expected %0d", addr, data, err, expect_err));
    endtask

    task wr_strb(int addr, bit [31:0] data, bit [3:0] strb, bit expect_err);
      bit err;
      env.apb.write_strb(16'(addr), data, strb, err);
      check(err == expect_err, $sformatf(
            "write 0x%04h strobes %b: pslverr %0d, expected %0d", addr, strb, err, expect_err));
    endtask

    task rd(int addr, output bit [31:0] data, input bit expect_err = 0);
      bit err;
      logic [31:0] value;
      env.apb.read(16'(addr), value, err);
      data = value;
      check(err == expect_err, $sformatf(
            "read 0x%04h: pslverr %0d, expected %0d", addr, err, expect_err));
    endtask

    // A transfer started on the clocking event of edge e - 4 completes at edge e, because the setup
    // phase is driven after edge e - 3 and the one wait state follows.
    task transfer_on_edge(bit write, int addr, bit [31:0] wdata, longint e,
                          output bit [31:0] rdata);
      real   idle = env.apb.idle_chance;
      string kind = write ? "write" : "read";
      check(edge_now() < e - 4, $sformatf(
            "%s of 0x%04h at edge %0d scheduled in time", kind, addr, e));
      env.apb.idle_chance = 0.0;
      wait_edge(e - 4);
      if (write) wr(addr, wdata);
      else rd(addr, rdata);
      env.apb.idle_chance = idle;
      check(env.apb.last_edge == e, $sformatf(
            "%s of 0x%04h completes at edge %0d (%0d)", kind, addr, e, env.apb.last_edge));
    endtask

    task rd_at(int addr, longint e, output bit [31:0] data);
      transfer_on_edge(0, addr, 32'h0, e, data);
    endtask

    task wr_at(int addr, bit [31:0] data, longint e);
      bit [31:0] unused;
      transfer_on_edge(1, addr, data, e, unused);
    endtask

    task rd_expect(int addr, bit [31:0] want, bit [31:0] mask = '1);
      bit [31:0] data;
      rd(addr, data);
      check((data & mask) == (want & mask), $sformatf(
            "read 0x%04h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, want, mask));
    endtask

    task freeze(bit on);
      wr(ADDR_CTRL, {31'b0, on});
    endtask

    task set_settle(int s);
      wr(ADDR_TRIM_CTRL, 32'(s));
      env.fe.settle = s;
    endtask

    // Staging of one channel's coefficients
    task stage_channel(int l, int offset, int gain, int skew);
      wr(BASE_OFFSET_STAGE + 4 * l, 32'(offset));
      wr(BASE_GAIN_STAGE + 4 * l, 32'(gain));
      wr(BASE_SKEW_STAGE + 4 * l, 32'(skew));
    endtask

    task stage_random(int lanes, bit with_skew, int offset_max = 2047, int gain_max = 32767);
      for (int i = 0; i < lanes; i++) begin
        int l = rng.range(0, LANES - 1);
        wr(BASE_OFFSET_STAGE + 4 * l, 32'(rng.range(-offset_max - 1, offset_max)));
        wr(BASE_GAIN_STAGE + 4 * l, 32'(rng.range(-gain_max - 1, gain_max)));
        if (with_skew) wr(BASE_SKEW_STAGE + 4 * l, 32'(rng.range(-SKEW_LIMIT, SKEW_LIMIT)));
      end
    endtask

    // Apply and wait until the model has taken it
    task apply_now(bit [2:0] fields);
      wr(ADDR_APPLY, {29'b0, fields});
      wait_apply_taken(200);
    endtask

    function bit model_busy(model_wait_e what);
      case (what)
        WAIT_APPLY: return sb.model.apply_pending;
        WAIT_SWITCH: return sb.model.switch_pending;
        default: return sb.model.event_busy;
      endcase
    endfunction

    // Step the model edge by edge until it no longer reports the request, at most limit edges
    task wait_model_idle(model_wait_e what, int limit, string text);
      model_sync();
      for (int i = 0; i < limit && model_busy(what); i++) begin
        @(vif.drv_cb);
        model_sync();
      end
      check(!model_busy(what), text);
    endtask

    task wait_apply_taken(int limit);
      wait_model_idle(WAIT_APPLY, limit, "apply taken in time");
    endtask

    task wait_switch_taken(int limit);
      wait_model_idle(WAIT_SWITCH, limit, "mode switch taken in time");
    endtask

    task wait_event_done(int limit);
      wait_model_idle(WAIT_EVENT, limit, "trim event done in time");
    endtask

    // Stage new codes on count channels drawn from 1 to last_lane, skipping channel 0 of the
    // second group, and return the channels in the order drawn
    task stage_trim_codes(int count, int last_lane, int code_min, int code_max,
                          output int lanes[$]);
      lanes.delete();
      model_sync();
      for (int i = 0; i < count; i++) begin
        int l = rng.range(1, last_lane);
        int code = rng.range(code_min, code_max);
        if (l == LANES / 2) l++;
        if (code == sb.model.code[sb.model.mode][l]) code++;
        wr(BASE_TRIM_STAGE + 4 * l, 32'(code));
        lanes.push_back(l);
      end
    endtask

    // Two channels of the first group, away from the reference channel
    task stage_move(output int lanes[$]);
      stage_trim_codes(2, LANES / 2 - 1, 40, 90, lanes);
    endtask

    // Next slot of the periodic frame sync at or after slot n
    function longint next_sync_slot(longint n);
      longint e = slot_edge(n);
      longint period = env.traffic.sync_period;
      longint phase = env.traffic.sync_phase;
      if (period <= 0) return -1;
      while (e % period != phase) e++;
      return e - sb.model.slot0_edge;
    endfunction

    function bit [31:0] all_lanes();
      return 32'((64'h1 << LANES) - 1);
    endfunction

    // Put a frame sync on a slot some slots ahead
    task sync_in(int slots, output longint sync_slot);
      sync_slot = slot_now() + longint'(slots);
      env.traffic.sync_at(slot_edge(sync_slot));
    endtask

    function lane_map_t identity_map();
      lane_map_t map;
      for (int l = 0; l < LANES; l++) map[l] = lane_idx_t'(l);
      return map;
    endfunction

    function lane_map_t random_map();
      lane_map_t map = identity_map();
      for (int i = LANES - 1; i > 0; i--) begin
        int j = rng.range(0, i);
        lane_idx_t t = map[i];
        map[i] = map[j];
        map[j] = t;
      end
      return map;
    endfunction

    task write_map(int mode, lane_map_t map);
      int base = (mode != 0) ? BASE_MAP_DUAL : BASE_MAP_SINGLE;
      for (int l = 0; l < LANES; l++) wr(base + 4 * l, 32'(map[l]));
    endtask

    // Read a register and let the scoreboard compare it with the model
    task peek(int addr);
      bit [31:0] data;
      rd(addr, data);
    endtask

    task read_status_block();
      peek(ADDR_STATUS);
      peek(ADDR_ERR);
      peek(ADDR_IRQ_STATUS);
    endtask

    task read_working_set(int lanes);
      for (int i = 0; i < lanes; i++) begin
        int l = rng.range(0, LANES - 1);
        peek(BASE_OFFSET + 4 * l);
        peek(BASE_GAIN + 4 * l);
        peek(BASE_SKEW + 4 * l);
        peek(BASE_ESQ + 4 * l);
      end
    endtask

    // A sync switch on a known sync slot, with the front end following on that slot
    task switch_at_sync(bit dual, lane_map_t map, output longint switch_slot);
      longint target;
      if (env.traffic.sync_period > 0) begin
        target = next_sync_slot(slot_now() + 8);
        wait_slot(target - 12);
        target = next_sync_slot(slot_now() + 8);
      end else sync_in(12, target);
      env.fe.schedule_mode(slot_edge(target), dual, map);
      wr(ADDR_MODE, {30'b0, 1'b1, dual});
      wait_switch_taken(400);
      switch_slot = sb.model.commits[$].slot;
      check(sb.model.commits[$].switched && switch_slot == target, $sformatf(
            "switch taken on sync slot %0d (model %0d)", target, switch_slot));
    endtask

    // An immediate switch. The front end follows from the slot the model names, a little late
    // for the frames already generated, which only changes the analog content of those frames.
    task switch_now(bit dual, lane_map_t map, output longint switch_slot);
      wr(ADDR_MODE, {30'b0, 1'b0, dual});
      wait_switch_taken(400);
      switch_slot = sb.model.commits[$].slot;
      env.fe.set_mode(dual, map);
    endtask

    task default_traffic();
      env.fe.randomize_mismatch(0.03, 0.02, 16.0, 0.2);
      env.fe.add_tone(0, 1500.0, 0.0731, 0.3);
      env.fe.add_tone(0, 300.0, 0.2113, 1.1);
      env.fe.add_tone(1, 1400.0, 0.1377, 0.7);
      env.fe.noise_rms = 1.0;
    endtask
  endclass

  // 1. ZERO COEFFICIENTS
  class tic_test_zero_coef extends tic_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("zero_coef", vif, seed);
      watchdog_cycles = 20000;
    endfunction

    task measure_latency(string mode_name, output longint latency);
      tic_latency_probe probe = new();
      env.mon.add_listener(probe);
      env.traffic.valid_enable = 0;
      wait_slots(40);
      probe.arm();
      env.traffic.valid_enable = 1;
      wait_slots(40);
      latency = probe.latency;
      note($sformatf("latency in %s mode: %0d frame clocks", mode_name, latency));
      check(latency > 0 && latency <= 24, $sformatf("%s latency %0d within 24", mode_name, latency
            ));
      check(latency == PIPE_LATENCY, $sformatf(
            "%s latency %0d is the specified 15", mode_name, latency));
    endtask

    virtual task body();
      tic_pass_probe pass = new();
      longint single_latency;
      longint dual_latency;
      longint switch_slot;
      env.mon.add_listener(pass);
      default_traffic();
      env.traffic.sync_period = 50;
      env.traffic.sync_phase  = 7;
      hw_reset();
      pass.enable = 1;
      freeze(1);

      // latency from reset
      wait_slots(30);
      check(sb.latency == PIPE_LATENCY, $sformatf(
            "first beat after reset at latency %0d", sb.latency));
      wait_slots(600);
      measure_latency("single-input", single_latency);

      // into dual-input mode at frame sync, then gaps
      switch_at_sync(1'b1, identity_map(), switch_slot);
      wait_slots(600);
      measure_latency("dual-input", dual_latency);
      env.traffic.gap_chance = 0.05;
      env.traffic.gap_min = 1;
      env.traffic.gap_max = 3;
      wait_slots(1500);
      env.traffic.gap_chance = 0.0;

      // back to single at once, and into dual again at once
      switch_now(1'b0, identity_map(), switch_slot);
      wait_slots(600);
      switch_now(1'b1, identity_map(), switch_slot);
      wait_slots(300);
      read_status_block();
      read_working_set(4);

      check(single_latency == dual_latency, $sformatf(
            "latency equal in both modes (%0d, %0d)", single_latency, dual_latency));
      check(pass.compared > 1000, $sformatf("%0d beats compared with 16 x", pass.compared));
      check(pass.failed == 0, $sformatf("%0d beats differ from 16 x", pass.failed));
    endtask
  endclass

  // 2. RANDOM COEFFICIENT LOADS
  class tic_test_coef_random extends tic_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("coef_random", vif, seed);
      watchdog_cycles = 60000;
    endfunction

    // Two applies back to back: the second is refused while the first waits for its sync
    task refused_while_pending();
      longint sync_slot;
      bit [31:0] data;
      wait_apply_taken(400);
      sync_slot = next_sync_slot(slot_now() + 1);
      if (sync_slot - slot_now() < 16) begin
        wait_slot(sync_slot + 1);
      end
      wr(ADDR_ERR, 32'hF);
      wr(ADDR_APPLY, 32'h103);
      wr(ADDR_APPLY, 32'h001);
      rd(ADDR_STATUS, data);
      check(data[2], "APPLY_PENDING while the first apply waits for its sync");
      rd(ADDR_ERR, data);
      check(data[0], "second apply refused while the first is pending");
      wait_apply_taken(400);
    endtask

    // A skew apply is refused unless calibration is frozen
    task skew_unfrozen();
      bit [31:0] data;
      freeze(0);
      wr(ADDR_ERR, 32'hF);
      wr(ADDR_APPLY, 32'h004);
      rd(ADDR_ERR, data);
      check(data[0], "skew apply refused while not frozen");
      rd(ADDR_STATUS, data);
      check(!data[2], "refused skew apply leaves nothing pending");
      freeze(1);
    endtask

    // A sync closer than 12 slots to the last sync commit holds the armed apply
    task sync_held();
      longint first;
      bit [31:0] data;
      first = next_sync_slot(slot_now() + 10);
      wait_slot(first - 8);
      wr(ADDR_APPLY, 32'h101);
      env.traffic.sync_at(slot_edge(first + 9));
      wait_slot(first + 1);
      wr(ADDR_ERR, 32'hF);
      wr(ADDR_APPLY, 32'h102);
      wait_slot(first + 12);
      rd(ADDR_ERR, data);
      check(data[3], "SYNC_HELD after a sync 9 slots from the last sync commit");
      rd(ADDR_STATUS, data);
      check(data[2], "held apply stays pending");
      wait_apply_taken(400);
      check(sb.model.commits[$].slot == next_sync_slot(first + 10), $sformatf(
            "held apply taken at the next sync (slot %0d)", sb.model.commits[$].slot));
    endtask

    // An immediate apply right after a commit waits for three free banks
    task immediate_waits();
      bit [31:0] data;
      longint first;
      wait_apply_taken(400);
      stage_random(4, 1);
      wr(ADDR_APPLY, 32'h007);
      wait_apply_taken(100);
      first = sb.model.commits[$].slot;
      wr(ADDR_APPLY, 32'h003);
      rd(ADDR_STATUS, data);
      if (slot_now() < first + HOLD_SLOTS - 1)
        check(data[2], "immediate apply waits while a replaced bank is held");
      wait_apply_taken(100);
      check(
          sb.model.commits[$].slot >= first + HOLD_SLOTS, $sformatf(
          "immediate apply taken at slot %0d, 12 or more after %0d", sb.model.commits[$].slot, first
          ));
    endtask

    // A switch and an apply on one slot merge into one commit, both at sync and both at once
    task merged_switch_apply(bit at_sync);
      longint switch_slot;
      int target;
      wait_apply_taken(400);
      model_sync();
      target = 1 - sb.model.mode;
      stage_random(4, 1);
      if (at_sync) begin
        longint sync_slot = next_sync_slot(slot_now() + 14);
        wait_slot(sync_slot - 12);
        sync_slot = next_sync_slot(slot_now() + 10);
        env.fe.schedule_mode(slot_edge(sync_slot), 1'(target), identity_map());
        wr(ADDR_MODE, {30'b0, 1'b1, 1'(target)});
        wr(ADDR_APPLY, 32'h107);
      end else begin
        // a commit first, so that both requests wait for three free banks together
        wr(ADDR_APPLY, 32'h001);
        wait_apply_taken(100);
        wr(ADDR_MODE, {30'b0, 1'b0, 1'(target)});
        wr(ADDR_APPLY, 32'h007);
      end
      wait_switch_taken(400);
      wait_apply_taken(400);
      switch_slot = sb.model.commits[$].slot;
      if (!at_sync) env.fe.set_mode(1'(target), identity_map());
      check(
          sb.model.commits[$].switched && sb.model.commits[$].applied == 3'b111 &&
            sb.model.commits[$].mode == target,
          $sformatf(
          "%s switch and apply merge into one commit on slot %0d",
          at_sync ? "sync" : "immediate",
          switch_slot
          ));
      read_working_set(3);
    endtask

    task random_phase(int iterations);
      for (int i = 0; i < iterations; i++) begin
        int action = rng.range(0, 9);
        case (action)
          0, 1: stage_random(rng.range(1, 6), 1);
          2, 3: wr(ADDR_APPLY, {23'b0, rng.chance(0.5), 5'b0, 3'(rng.range(1, 7))});
          4: begin
            wr(ADDR_APPLY, {23'b0, rng.chance(0.5), 5'b0, 3'(rng.range(1, 7))});
            wr(ADDR_APPLY, {23'b0, rng.chance(0.5), 5'b0, 3'(rng.range(1, 7))});
          end
          5: read_status_block();
          6: read_working_set(2);
          7: wr(ADDR_ERR, 32'hF);
          8: begin
            if (rng.chance(0.3)) begin
              freeze(0);
              wr(ADDR_APPLY, {23'b0, rng.chance(0.5), 5'b0, 3'(rng.range(1, 7))});
              freeze(1);
            end else wait_slots(rng.range(0, 20));
          end
          default: begin
            // extra sync pulses, some closer than 12 slots to the last sync commit
            env.traffic.sync_at(slot_edge(slot_now() + longint'(rng.range(3, 20))));
            wait_slots(rng.range(0, 10));
          end
        endcase
      end
    endtask

    virtual task body();
      default_traffic();
      env.traffic.sync_period = longint'(40) + longint'(rng.range(0, 40));
      env.traffic.sync_phase  = longint'(rng.range(0, 30));
      hw_reset();
      freeze(1);
      wait_slots(20);

      refused_while_pending();
      skew_unfrozen();
      sync_held();
      immediate_waits();
      random_phase(250);

      merged_switch_apply(1'b1);
      refused_while_pending();
      immediate_waits();
      random_phase(250);
      merged_switch_apply(1'b0);
      random_phase(100);
      wait_apply_taken(400);
      read_working_set(4);
      check(sb.model.commits.size() > 20, $sformatf("%0d commits made", sb.model.commits.size()));
    endtask
  endclass

  // 3. DESIGN-REVIEW RING SEQUENCES
  class tic_test_ring_review extends tic_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("ring_review", vif, seed);
      watchdog_cycles = 30000;
    endfunction

    function int commit_index_at(longint slot);
      foreach (sb.model.commits[i]) if (sb.model.commits[i].slot == slot) return i;
      return -1;
    endfunction

    // A deferrable commit, then an immediate switch and a sync apply inside 12 slots. The sync
    // commit must land on its sync slot and the switch waits for three free banks.
    task banks_sequence();
      longint deferred;
      longint sync_slot;
      int index;
      stage_random(LANES, 0);
      wait_slots(30);
      wr(ADDR_APPLY, 32'h001);
      deferred = last_apb_slot() + 1;
      wr(ADDR_MODE, {30'b0, 1'b0, 1'(1 - sb.model.mode)});
      wr(ADDR_APPLY, 32'h102);
      sync_in(3, sync_slot);
      note($sformatf("deferrable apply from slot %0d, sync apply on slot %0d", deferred, sync_slot
           ));
      wait_slot(sync_slot + 1);
      model_sync();
      index = commit_index_at(deferred);
      check(index >= 0 && sb.model.commits[index].source == "deferrable", $sformatf(
            "immediate apply taken on slot %0d", deferred));
      index = commit_index_at(sync_slot);
      check(index >= 0 && sb.model.commits[index].source == "sync", $sformatf(
            "sync apply lands on its sync slot %0d", sync_slot));
      check(sb.model.switch_pending, "immediate switch still waits after the sync commit");
      begin
        bit [31:0] data;
        longint k;
        int want;
        rd(ADDR_STATUS, data);
        k = last_apb_slot();
        want = 3 - ((k - 1 < deferred + HOLD_SLOTS) ? 1 : 0) - ((k - 1 < sync_slot + HOLD_SLOTS) ? 1 : 0);
        check(data[1] && data[10:8] == 3'(want), $sformatf(
              "STATUS %08h at slot %0d: switch pending and %0d free banks", data, k, want));
      end
      wait_switch_taken(100);
      check(sb.model.commits[$].slot == sync_slot + HOLD_SLOTS, $sformatf(
            "immediate switch taken on slot %0d, expected %0d (first slot with three free banks)",
            sb.model.commits[$].slot,
            sync_slot + HOLD_SLOTS
            ));
      env.fe.set_mode(1'(sb.model.mode), identity_map());
    endtask

    // A trim strobe, a sync on the next slot and an immediate apply two slots after the sync.
    // The landing still lands on strobe + 1 + S.
    task landing_sequence();
      longint accept;
      longint strobe;
      longint land;
      longint apply_slot;
      int index;
      set_settle(5);
      for (int l = 1; l < LANES; l += 4) wr(BASE_TRIM_STAGE + 4 * l, 32'(rng.range(50, 80)));
      stage_random(LANES, 0);
      wait_slots(30);
      flags.clear();
      wr(ADDR_TRIM_MOVE, 32'h1);
      accept = last_apb_slot();
      strobe = accept + MOVE_PREP;
      land   = strobe + 6;
      env.traffic.sync_at(slot_edge(strobe + 1));
      wr(ADDR_APPLY, 32'h101);
      wr_at(ADDR_APPLY, 32'h002, slot_edge(strobe + 3));
      apply_slot = last_apb_slot();
      note($sformatf(
           "move accepted at %0d, strobe %0d, sync %0d, immediate apply at %0d",
           accept,
           strobe,
           strobe + 1,
           apply_slot
           ));
      model_sync();
      check(sb.model.event_strobe_slot == strobe, $sformatf(
            "move strobed on slot %0d, expected %0d", sb.model.event_strobe_slot, strobe));
      wait_slot(land + 1);
      model_sync();
      index = commit_index_at(strobe + 1);
      check(index >= 0 && sb.model.commits[index].source == "sync",
            "sync commit on the slot after the strobe");
      index = commit_index_at(land);
      check(index >= 0 && sb.model.commits[index].landed, $sformatf(
            "landing commit on slot %0d", land));
      check(sb.model.commit_of_slot(land) != sb.model.commit_of_slot(land - 1),
            "landing slot uses a new snapshot");
      check(flags.strobe_edges.size() == 1 && flags.strobe_edges[0] == slot_edge(strobe + 1),
            "trim_update seen once, at the edge after the strobe slot");
      check(flags.flagged_beats == 0, "no frame flagged around a software move");
      peek(ADDR_STATUS);
      wait_apply_taken(100);
      check(apply_slot == strobe + 3, $sformatf("immediate apply written at slot %0d", apply_slot));
      check(sb.model.commits[$].slot == land + HOLD_SLOTS, $sformatf(
            "immediate apply taken on slot %0d, expected %0d (three free banks after the landing)",
            sb.model.commits[$].slot,
            land + HOLD_SLOTS
            ));
      for (int l = 1; l < LANES; l += 4) peek(BASE_SKEW + 4 * l);
    endtask

    // A sync apply alone on a quiet ring, with a read on the edge after the sync slot or the one
    // after that. A commit on slot s reaches the registers at edge s + 1, so a read at edge s + 1
    // still shows the old bank, the pending apply and free(s) = 3, and a read at s + 2 shows the
    // new bank, nothing pending and free(s + 1) = 2.
    task status_timing(longint lag, bit working_set);
      longint sync_slot;
      bit [31:0] data;
      int old_bank;
      int new_bank;
      int lane = rng.range(0, LANES - 1);
      int old_offset;
      int new_offset;
      wait_slots(30);
      rd(ADDR_STATUS, data);
      check(data[2:1] == 0 && data[10:8] == 3, $sformatf(
            "quiet ring before the timed read (STATUS %08h)", data));
      old_bank = int'(data[6:5]);
      new_bank = (old_bank == 0) ? 1 : 0;
      rd(BASE_OFFSET + 4 * lane, data);
      old_offset = sign_extend(data, 12);
      new_offset = (old_offset > 0) ? old_offset - 100 - rng.range(0, 500) :
          old_offset + 100 + rng.range(0, 500);
      wr(BASE_OFFSET_STAGE + 4 * lane, 32'(new_offset));
      wr(ADDR_APPLY, 32'h101);
      sync_in(12, sync_slot);
      if (working_set) begin
        rd_at(BASE_OFFSET + 4 * lane, slot_edge(sync_slot) + lag, data);
        check(sign_extend(data, 12) == ((lag >= 2) ? new_offset : old_offset), $sformatf(
              "OFFSET[%0d] read at sync slot + %0d is %0d (old %0d, new %0d)",
              lane,
              lag,
              sign_extend(
                  data, 12
              ),
              old_offset,
              new_offset
              ));
      end else begin
        rd_at(ADDR_STATUS, slot_edge(sync_slot) + lag, data);
        if (lag >= 2)
          check(!data[2] && data[6:5] == 2'(new_bank) && data[10:8] == 2, $sformatf(
                "STATUS at sync slot + %0d: %08h, expected no apply pending, bank %0d, 2 free",
                lag,
                data,
                new_bank
                ));
        else
          check(data[2] && data[6:5] == 2'(old_bank) && data[10:8] == 3, $sformatf(
                "STATUS at sync slot + %0d: %08h, expected apply pending, bank %0d, 3 free",
                lag,
                data,
                old_bank
                ));
      end
      wait_apply_taken(100);
    endtask

    virtual task body();
      default_traffic();
      env.traffic.sync_period = 0;
      hw_reset();
      freeze(1);
      for (int round = 0; round < 3; round++) begin
        banks_sequence();
        landing_sequence();
      end
      for (longint lag = 1; lag <= 3; lag++) begin
        status_timing(lag, 1'b0);
        status_timing(lag, 1'b1);
      end
      read_status_block();
    endtask
  endclass

  // 4. STATIC ACCURACY
  class tic_test_static_accuracy extends tic_test;
    function new(virtual tic_tb_if vif, longint unsigned seed, string name = "static_accuracy");
      super.new(name, vif, seed);
      watchdog_cycles = 200000;
    endfunction

    // Coefficients from the front end's own mismatch, for the present lane map
    task load_known(lane_map_t map);
      for (int l = 0; l < LANES; l++) begin
        int p = int'(map[l]);
        int offset = int'($floor(16.0 * env.fe.offset[p] + 0.5));
        int gain = int'($floor((1.0 / env.fe.gain[p] - 1.0) * 262144.0 + 0.5));
        int skew = int'($floor(env.fe.skew[p] * 1048576.0 + 0.5));
        if (skew > SKEW_LIMIT) skew = SKEW_LIMIT;
        if (skew < -SKEW_LIMIT) skew = -SKEW_LIMIT;
        stage_channel(l, offset, gain, skew);
      end
      wr(ADDR_APPLY, 32'h007);
      wait_apply_taken(100);
    endtask

    // Run the spectrum script on one group and return its exit status and the worst spur. NumPy's
    // BLAS runs on one thread, because the runs of a test list already share the cores.
    function int spectrum(string path, int group, output real worst);
      string out_path = {path, $sformatf(".g%0d.out", group)};
      string line;
      int status;
      int file;
      status = $system(
          $sformatf(
              "OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 python3 dv/python/tic_spectrum.py %s --group %0d --limit -70 > %s 2>&1",
              path,
              group,
              out_path
          )
      );
      worst = -400.0;
      file = $fopen(out_path, "r");
      if (file == 0) return -1;
      while ($fgets(
          line, file
      ) > 0) begin
        real freq;
        real level;
        if ($sscanf(line, "%f fs %f dBc", freq, level) == 2 && level > worst) worst = level;
        if (line.len() > 14 && line.substr(0, 13) == "spectrum: MISS") $write("%s", line);
        if (line.len() > 15 && line.substr(0, 14) == "spectrum: ERROR") $write("%s", line);
      end
      $fclose(file);
      return status;
    endfunction

    task measure(bit dual, real tone_freq, output int status, output real worst);
      tic_capture capture = new();
      int k = dual ? LANES / 2 : LANES;
      int bin = int'($floor(tone_freq * 8192.0 + 0.5)) | 1;
      real freq = real'(bin) / 8192.0;
      string mode_name;
      string path;
      mode_name = dual ? "dual" : "single";
      for (int g = 0; g < GROUPS; g++) env.fe.set_silence(g);
      env.fe.add_tone(0, 1800.0, freq, rng.uniform_range(0.0, 6.28));
      if (dual) env.fe.add_tone(1, 1700.0, freq * 0.93, rng.uniform_range(0.0, 6.28));
      wait_slots(40);
      env.mon.add_listener(capture);
      capture.arm(8192 / k, dual);
      capture.wait_done();
      path = $sformatf("%s/%s_%0d_%0d_%s_%0d.txt", run_dir(), name, LANES, seed, mode_name, bin);
      check(capture.write_file(path), {"capture file written: ", path});
      status = 0;
      worst  = -400.0;
      for (int g = 0; g < (dual ? 2 : 1); g++) begin
        real group_worst;
        int  result = spectrum(path, g, group_worst);
        if (result != 0) status = result;
        if (group_worst > worst) worst = group_worst;
      end
      if (status == 0)
        note($sformatf("%s mode, tone %0.4f fs: worst spur %0.2f dBc", mode_name, freq, worst));
      else
        note($sformatf(
             "%s mode, tone %0.4f fs: worst spur %0.2f dBc, limit missed or script failed",
             mode_name,
             freq,
             worst
             ));
    endtask

    virtual task body();
      real tones[7] = '{0.02, 0.05, 0.09, 0.13, 0.17, 0.21, 0.24};
      longint switch_slot;
      int status;
      real overall = -400.0;
      void'($system({"mkdir -p ", run_dir()}));
      env.fe.randomize_mismatch(0.03, 0.02, 16.0, 0.0);
      env.fe.noise_rms = tic_frontend::noise_for_snr(1800.0, 60.0);
      env.traffic.sync_period = 64;
      hw_reset();
      freeze(1);
      for (int m = 0; m < 2; m++) begin
        if (m == 1) switch_at_sync(1'b1, identity_map(), switch_slot);
        load_known(identity_map());
        foreach (tones[i]) begin
          real   worst;
          string mode_name = (m == 1) ? "dual" : "single";
          measure(m == 1, tones[i], status, worst);
          check(status == 0 && worst > -400.0 && worst <= -70.0, $sformatf(
                "%s mode tone %0.2f fs: spurs at or below -70 dBc", mode_name, tones[i]));
          if (worst > overall) overall = worst;
        end
      end
      note($sformatf("worst spur over every tone and mode: %0.2f dBc", overall));
    endtask
  endclass

  // 5. STATIC ACCURACY AT THE TRIMMED OPERATING POINT
  // The front end's skews lie within 0.06 Ts. Software moves take out the coarse part with codes
  // chosen from the nominal step, and the digital skew loaded is what the true step leaves.
  class tic_test_static_trimmed extends tic_test_static_accuracy;
    real worst_residual;

    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new(vif, seed, "static_trimmed");
      watchdog_cycles = 200000;
      worst_residual  = 0.0;
    endfunction

    task trim_and_load(lane_map_t map);
      int codes[LANES];
      int skews[LANES];
      bit [31:0] data;
      model_sync();
      for (int l = 0; l < LANES; l++) begin
        int p = int'(map[l]);
        int code = 64 + int'($floor(env.fe.skew[p] / env.fe.step_nominal + 0.5));
        if (code < 0) code = 0;
        if (code > 127) code = 127;
        codes[l] = code;
        wr(BASE_TRIM_STAGE + 4 * l, 32'(code));
      end
      wr(ADDR_TRIM_MOVE, 1);
      rd(ADDR_ERR, data);
      check(!data[ERR_MOVE_REFUSED], "trim move accepted");
      wait_event_done(100);
      wait_slots(10);
      for (int l = 0; l < LANES; l++) begin
        int  p = int'(map[l]);
        real residual = env.fe.skew[p] - real'(codes[l] - 64) * env.fe.step_true(p);
        int  offset = int'($floor(16.0 * env.fe.offset[p] + 0.5));
        int  gain = int'($floor((1.0 / env.fe.gain[p] - 1.0) * 262144.0 + 0.5));
        int  skew = int'($floor(residual * 1048576.0 + 0.5));
        check(vif.trim_code[p] == trim_code_t'(codes[l]) && env.fe.code[p] == codes[l], $sformatf(
              "lane %0d runs code %0d", p, codes[l]));
        check(skew >= -SKEW_LIMIT && skew <= SKEW_LIMIT, $sformatf(
              "channel %0d: residual %0.5f Ts inside the digital range", l, residual));
        if (residual > worst_residual) worst_residual = residual;
        if (-residual > worst_residual) worst_residual = -residual;
        stage_channel(l, offset, gain, skew);
        skews[l] = skew;
      end
      wr(ADDR_APPLY, 32'h007);
      wait_apply_taken(100);
      for (int l = 0; l < LANES; l++) begin
        rd_expect(BASE_SKEW + 4 * l, 32'(skews[l]));
        rd_expect(BASE_TRIM_CODE + 4 * l, 32'(codes[l]));
      end
    endtask

    virtual task body();
      real tones[7] = '{0.02, 0.05, 0.09, 0.13, 0.17, 0.21, 0.24};
      real worst_mode[2] = '{-400.0, -400.0};
      lane_map_t map = identity_map();
      longint switch_slot;
      int status;
      void'($system({"mkdir -p ", run_dir()}));
      env.fe.randomize_mismatch(0.06, 0.02, 16.0, 0.2);
      env.fe.noise_rms = tic_frontend::noise_for_snr(1800.0, 60.0);
      env.traffic.sync_period = 64;
      hw_reset();
      freeze(1);
      for (int m = 0; m < 2; m++) begin
        string mode_name = (m == 1) ? "dual" : "single";
        if (m == 1) begin
          map = random_map();
          write_map(1, map);
          switch_at_sync(1'b1, map, switch_slot);
          wait_slots(20);
        end
        trim_and_load(map);
        foreach (tones[i]) begin
          real worst;
          measure(m == 1, tones[i], status, worst);
          check(status == 0 && worst > -400.0 && worst <= -70.0, $sformatf(
                "%s mode tone %0.2f fs: spurs at or below -70 dBc", mode_name, tones[i]));
          if (worst > worst_mode[m]) worst_mode[m] = worst;
        end
      end
      note($sformatf("largest residual skew after the trims: %0.5f Ts", worst_residual));
      note($sformatf("worst spur: single %0.2f dBc, dual %0.2f dBc", worst_mode[0], worst_mode[1]));
    endtask
  endclass

  // 6. SOFTWARE TRIM MOVES
  class tic_test_trim_moves extends tic_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("trim_moves", vif, seed);
      watchdog_cycles = 60000;
    endfunction

    // Stage new codes on a few channels, never channel 0 of a group and never a rail code
    task stage_codes(int count);
      int lanes[$];
      stage_trim_codes(count, LANES - 1, 34, 94, lanes);
    endtask

    // Post-landing skew as the specification computes it, from the model's working set
    function int expected_skew(int l);
      int mode = sb.model.mode;
      longint d = longint'(sb.model.work[mode].skew[l]);
      longint delta = longint'(sb.model.trim_stage[l]) - longint'(sb.model.code[mode][l]);
      d = d - delta * longint'(sb.model.step[mode][l]);
      if (d > longint'(SKEW_LIMIT)) d = longint'(SKEW_LIMIT);
      if (d < -longint'(SKEW_LIMIT)) d = -longint'(SKEW_LIMIT);
      return int'(d);
    endfunction

    task plain_move();
      int want[LANES];
      bit moved[LANES];
      longint accept;
      longint strobe;
      bit [31:0] data;
      stage_codes(rng.range(1, 5));
      model_sync();
      for (int l = 0; l < LANES; l++) begin
        moved[l] = sb.model.trim_stage[l] != sb.model.code[sb.model.mode][l];
        want[l]  = moved[l] ? expected_skew(l) : sb.model.work[sb.model.mode].skew[l];
      end
      flags.clear();
      wr(ADDR_TRIM_MOVE, 32'h1);
      accept = last_apb_slot();
      rd(ADDR_STATUS, data);
      check(data[4], "TRIM_BUSY after an accepted move");
      wait_event_done(100);
      strobe = sb.model.event_strobe_slot;
      check(strobe >= accept + MOVE_PREP, $sformatf(
            "strobe slot %0d at least k + TRIM_PREP (k = %0d)", strobe, accept));
      check(flags.strobe_edges.size() == 1 && flags.strobe_edges[0] == slot_edge(strobe + 1),
            "one trim_update, in the cycle after the strobe slot");
      check(sb.model.land_slots[$] == strobe + 1 + sb.model.settle, "landing at n + 1 + S");
      for (int l = 0; l < LANES; l++) begin
        if (moved[l]) begin
          rd_expect(BASE_SKEW + 4 * l, 32'(want[l]));
          rd_expect(BASE_TRIM_CODE + 4 * l, 32'(sb.model.trim_stage[l]));
        end
      end
      check(flags.flagged_beats == 0, "a software move flags no frame");
    endtask

    // A sync commit between strobe and landing
    task move_with_sync();
      longint accept;
      longint sync_slot;
      set_settle(rng.range(3, 5));
      stage_codes(3);
      stage_random(2, 0);
      wait_slots(20);
      wr(ADDR_TRIM_MOVE, 32'h1);
      accept = last_apb_slot();
      wr(ADDR_APPLY, 32'h103);
      sync_slot = accept + MOVE_PREP + longint'(rng.range(1, int'(sb.model.settle)));
      env.traffic.sync_at(slot_edge(sync_slot));
      wait_event_done(200);
      wait_apply_taken(100);
      check(sb.model.event_strobe_slot == accept + MOVE_PREP, "move strobed at k + TRIM_PREP");
      check(sb.model.event_strobe_slot < sync_slot && sb.model.land_slots[$] > sync_slot, $sformatf(
            "sync commit on slot %0d between strobe %0d and landing %0d",
            sync_slot,
            sb.model.event_strobe_slot,
            sb.model.land_slots[$]
            ));
    endtask

    // A sync apply on the landing slot itself merges with the landing into one commit
    task move_sync_on_landing();
      longint accept;
      longint land;
      int index = -1;
      set_settle(rng.range(2, 5));
      stage_codes(3);
      stage_random(3, 0);
      wait_slots(20);
      wr(ADDR_TRIM_MOVE, 32'h1);
      accept = last_apb_slot();
      land   = accept + MOVE_PREP + 1 + sb.model.settle;
      wr(ADDR_APPLY, 32'h103);
      env.traffic.sync_at(slot_edge(land));
      wait_event_done(100);
      wait_apply_taken(100);
      foreach (sb.model.commits[i]) if (sb.model.commits[i].slot == land) index = i;
      check(
          index >= 0 && sb.model.commits[index].source == "sync" &&
            sb.model.commits[index].landed && sb.model.commits[index].applied == 3'b011,
          $sformatf("sync apply and landing merge into one commit on slot %0d", land));
      for (int l = 0; l < LANES; l++) peek(BASE_SKEW + 4 * l);
    endtask

    // A mode switch after the strobe and before the landing folds the held pairs into the
    // outgoing context. A switch before the strobe drops the move.
    task move_then_switch(bit after_strobe);
      longint accept;
      longint sync_slot;
      longint switch_slot;
      bit [31:0] data;
      int outgoing;
      lane_map_t map = identity_map();
      set_settle(5);
      stage_codes(3);
      wait_slots(20);
      model_sync();
      outgoing = sb.model.mode;
      wr(ADDR_ERR, 32'hF);
      if (after_strobe) begin
        wr(ADDR_TRIM_MOVE, 32'h1);
        accept = last_apb_slot();
        wr(ADDR_MODE, {30'b0, 1'b1, 1'(1 - outgoing)});
        sync_slot = accept + MOVE_PREP + 2;
      end else begin
        wr(ADDR_MODE, {30'b0, 1'b1, 1'(1 - outgoing)});
        wr(ADDR_TRIM_MOVE, 32'h1);
        accept = last_apb_slot();
        sync_slot = accept + 2;
      end
      env.traffic.sync_at(slot_edge(sync_slot));
      env.fe.schedule_mode(slot_edge(sync_slot), 1'(1 - outgoing), map);
      wait_switch_taken(100);
      model_sync();
      check(sb.model.commits[$].slot == sync_slot, $sformatf("switch on sync slot %0d", sync_slot));
      check(!sb.model.event_busy, "mode switch cancels the move");
      check(
          after_strobe == (sb.model.strobe_slots.size() >= 2 &&
                             sb.model.strobe_slots[$-1] == accept + MOVE_PREP),
          after_strobe ? "move strobed before the switch" : "move not strobed before the switch");
      rd(ADDR_ERR, data);
      check(data[2] == !after_strobe,
            after_strobe ? "no MOVE_REFUSED when the strobe went out" :
            "MOVE_REFUSED when the switch drops a move before its strobe");
      wait_slots(30);
      // back to the outgoing mode, where the held pairs must be in the working set
      switch_at_sync(1'(outgoing), map, switch_slot);
      wait_slots(20);
      for (int l = 0; l < LANES; l++) begin
        peek(BASE_SKEW + 4 * l);
        peek(BASE_TRIM_CODE + 4 * l);
      end
    endtask

    // Refusals: not frozen, event busy, apply pending
    task refusals();
      bit [31:0] data;
      stage_codes(2);
      freeze(0);
      wr(ADDR_ERR, 32'hF);
      wr(ADDR_TRIM_MOVE, 32'h1);
      rd(ADDR_ERR, data);
      check(data[2], "move refused while not frozen");
      freeze(1);
      wr(ADDR_ERR, 32'hF);
      wr(ADDR_TRIM_MOVE, 32'h1);
      wr(ADDR_TRIM_MOVE, 32'h1);
      rd(ADDR_ERR, data);
      check(data[2], "move refused while an event is busy");
      wait_event_done(100);
      wr(ADDR_ERR, 32'hF);
      wr(ADDR_APPLY, 32'h101);
      wr(ADDR_TRIM_MOVE, 32'h1);
      rd(ADDR_ERR, data);
      check(data[2], "move refused while an apply is pending");
      env.traffic.sync_at(slot_edge(slot_now() + 5));
      wait_apply_taken(400);
    endtask

    virtual task body();
      bit [31:0] data;
      default_traffic();
      env.fe.randomize_mismatch(0.02, 0.01, 8.0, 0.2);
      env.traffic.sync_period = 0;
      hw_reset();

      // reset codes strobed with strobe slot 0
      check(flags.strobe_edges.size() >= 1 && flags.strobe_edges[$] == slot_edge(1),
            "reset codes strobed after reset (trim_update at edge r + 3)");
      if (flags.strobe_codes.size() > 0)
        for (int p = 0; p < LANES; p++)
          check(flags.strobe_codes[$][p] == 7'd64, $sformatf("reset code 64 on lane %0d", p));

      freeze(1);
      stage_random(LANES, 1, 400, 4000);
      apply_now(3'b111);
      for (int i = 0; i < 8; i++) begin
        set_settle(rng.range(1, 5));
        plain_move();
      end
      move_with_sync();
      move_sync_on_landing();
      refusals();
      move_then_switch(1);
      move_then_switch(0);
      set_settle(rng.range(1, 5));
      plain_move();
      rd(ADDR_STATUS, data);
      check(data[3], "FREEZE_ACK with freeze on and no event busy");
    endtask
  endclass

  // 7. LANE MAPS AND FLAGS
  class tic_test_lanes_flags extends tic_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("lanes_flags", vif, seed);
      watchdog_cycles = 60000;
    endfunction

    task pattern_phase(traffic_src_e source, int mode_value);
      bit [31:0] data;
      longint injected_before[LANES];
      int lanes[$];
      // a ramp started just below the rail puts +2047 and -2048 on every lane, without overrange
      if (source == TRAFFIC_RAMP) begin
        wr(ADDR_OVR_STATUS, all_lanes());
        env.traffic.seed_pattern(12'sd2040);
      end
      env.traffic.source = source;
      wr(ADDR_PATTERN, 32'(mode_value));
      wait_slots(10);
      if (source == TRAFFIC_RAMP) begin
        rd(ADDR_OVR_STATUS, data);
        check(data == all_lanes(), $sformatf("rail codes flag every channel (OVR_STATUS %08h)", data
              ));
      end
      wr(ADDR_PATTERN_ERR, all_lanes());
      rd_expect(ADDR_PATTERN_ERR, 0);
      foreach (injected_before[p]) injected_before[p] = env.traffic.injected[p];
      wr(ADDR_IRQ_ENABLE, 32'h10);
      // isolated single errors on a few lanes
      for (int i = 0; i < 3; i++) begin
        int p = rng.range(0, LANES - 1);
        lanes.push_back(p);
        env.traffic.inject_error(edge_now() + 5 + 10 * i, LANES'(1) << p);
      end
      wait_slots(50);
      check(vif.irq === 1'b1, "irq_o high with PATTERN enabled");
      rd(ADDR_PATTERN_ERR, data);
      foreach (lanes[i]) check(data[lanes[i]], $sformatf("PATTERN_ERR bit of lane %0d", lanes[i]));
      for (int p = 0; p < LANES; p++) begin
        longint injected = env.traffic.injected[p] - injected_before[p];
        rd(BASE_PATTERN_COUNT + 4 * p, data);
        if (injected > 0)
          check(data == 32'(2 * injected), $sformatf(
                "lane %0d: PATTERN_COUNT %0d for %0d flipped samples", p, data, injected));
        else check(data == 0, $sformatf("lane %0d: no pattern errors counted", p));
      end
      rd_expect(ADDR_IRQ_STATUS, 32'h10, 32'h10);
      wr(ADDR_PATTERN_ERR, all_lanes());
      wr(ADDR_IRQ_STATUS, 32'h10);
      wait_slots(4);
      check(vif.irq === 1'b0, "irq_o low after the W1C clear");
      // valid gaps never count as errors
      env.traffic.gap_chance = 0.1;
      wait_slots(200);
      env.traffic.gap_chance = 0.0;
      rd_expect(ADDR_PATTERN_ERR, 0);
      wr(ADDR_PATTERN, 0);
      wr(ADDR_IRQ_ENABLE, 0);
      env.traffic.source = TRAFFIC_FRONTEND;
    endtask

    task overrange_phase();
      bit [31:0] data;
      wr(ADDR_OVR_STATUS, all_lanes());
      rd_expect(ADDR_OVR_STATUS, 0);
      env.fe.add_burst(edge_now() + 10, 40, 1.6);
      wait_slots(80);
      rd(ADDR_OVR_STATUS, data);
      check(data != 0, "OVR_STATUS set by the clipping burst");
      for (int l = 0; l < LANES; l++) peek(BASE_OVR_COUNT + 4 * l);
      wr(ADDR_OVR_STATUS, data & 32'h5555_5555);
      for (int l = 0; l < LANES; l++) peek(BASE_OVR_COUNT + 4 * l);
      peek(ADDR_OVR_STATUS);
    endtask

    virtual task body();
      lane_map_t dual_map;
      lane_map_t single_map;
      longint switch_slot;
      bit [31:0] data;
      default_traffic();
      env.traffic.sync_period = 80;
      env.traffic.sync_phase  = 5;
      hw_reset();
      freeze(1);
      set_settle(5);
      stage_random(LANES, 1, 300, 3000);
      apply_now(3'b111);

      // the running mode's map cannot be written
      wr(BASE_MAP_SINGLE + 4 * 3, 32'd5, 1'b1);
      rd_expect(BASE_MAP_SINGLE + 4 * 3, 32'd3);

      // a map that is not a permutation refuses the switch
      wr(BASE_MAP_DUAL + 4 * 1, 32'd0);
      wr(ADDR_ERR, 32'hF);
      wr(ADDR_MODE, 32'h1);
      rd(ADDR_ERR, data);
      check(data[1], "switch into a mode whose map is not a permutation is refused");
      rd(ADDR_STATUS, data);
      check(!data[1], "refused switch leaves nothing pending");

      // dual-input mode through a random map
      dual_map = random_map();
      write_map(1, dual_map);
      stage_random(LANES, 1, 300, 3000);
      wr(ADDR_APPLY, 32'h107);
      flags.clear();
      switch_at_sync(1'b1, dual_map, switch_slot);
      wait_slots(40);
      begin
        int count = flags.flagged_between(
            slot_edge(switch_slot - 1 + PIPE_LATENCY), slot_edge(switch_slot + 40)
        );
        note($sformatf("switch into dual at sync flags %0d frames", count));
        check(count == int'(sb.model.settle) + 3, $sformatf(
              "switch flags %0d frames, S + 3 = %0d", count, sb.model.settle + 3));
      end
      check(flags.flagged_beats <= 8, $sformatf(
            "mode switch flags %0d frames, at most 8", flags.flagged_beats));
      rd_expect(ADDR_IRQ_STATUS, 32'h40, 32'h40);
      wr(ADDR_IRQ_STATUS, 32'h40);

      // single-input mode through another map, switched at once
      single_map = random_map();
      write_map(0, single_map);
      wr(BASE_MAP_DUAL + 4 * 2, 32'd1, 1'b1);
      flags.clear();
      switch_now(1'b0, single_map, switch_slot);
      wait_slots(40);
      note($sformatf("switch into single at once flags %0d frames", flags.flagged_beats));
      check(flags.flagged_beats <= 8, $sformatf(
            "immediate switch flags %0d frames", flags.flagged_beats));

      overrange_phase();

      // gaps in the input and their flags
      env.traffic.gap_chance = 0.08;
      env.traffic.gap_min = 1;
      env.traffic.gap_max = 4;
      flags.clear();
      wait_slots(600);
      env.traffic.gap_chance = 0.0;
      check(flags.flagged_beats > 0, "gaps flag their neighbours");

      pattern_phase(TRAFFIC_RAMP, 1);
      pattern_phase(TRAFFIC_PRBS, 2);

      // back into dual-input mode under traffic, at once
      wait_slots(30);
      flags.clear();
      switch_now(1'b1, dual_map, switch_slot);
      wait_slots(40);
      note($sformatf("switch back into dual at once flags %0d frames", flags.flagged_beats));
      check(flags.flagged_beats <= 8, $sformatf("switch back flags %0d frames", flags.flagged_beats
            ));
      overrange_phase();
      read_status_block();
    endtask
  endclass

  // 8. CHECKER AND OVERRANGE TIMING
  class tic_test_checker_timing extends tic_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("checker_timing", vif, seed);
      watchdog_cycles = 20000;
    endfunction

    // A mismatch in slot n is counted at edge n + 2 and a clip in slot n at edge n + 4. A read at
    // edge k shows what was counted before edge k, and a clear meeting a count keeps the bit and a
    // count of 1. A flipped ramp sample mismatches in slots n and n + 1.
    task checker_timing();
      bit [31:0] data;
      longint n;
      int p;
      env.traffic.seed_pattern(12'sd0);
      env.traffic.source = TRAFFIC_RAMP;
      wr(ADDR_PATTERN, 1);
      wr(ADDR_IRQ_ENABLE, 32'h10);
      wait_slots(10);
      for (longint lag = 1; lag <= 4; lag++) begin
        p = rng.range(0, LANES - 1);
        wr(ADDR_PATTERN_ERR, all_lanes());
        wr(ADDR_IRQ_STATUS, 32'h10);
        n = slot_now() + 12;
        env.traffic.inject_error(slot_edge(n), LANES'(1) << p);
        rd_at(ADDR_PATTERN_ERR, slot_edge(n) + lag, data);
        check(data == ((lag >= 3) ? 32'h1 << p : 0), $sformatf(
              "PATTERN_ERR %08h at slot + %0d after a flip of lane %0d", data, lag, p));
        rd_expect(BASE_PATTERN_COUNT + 4 * p, 2);
      end
      for (longint lag = 3; lag <= 4; lag++) begin
        p = rng.range(0, LANES - 1);
        wr(ADDR_PATTERN_ERR, all_lanes());
        wr(ADDR_IRQ_STATUS, 32'h10);
        n = slot_now() + 12;
        env.traffic.inject_error(slot_edge(n), LANES'(1) << p);
        rd_at(ADDR_IRQ_STATUS, slot_edge(n) + lag, data);
        check(data[IRQ_BIT_PATTERN] == (lag >= 4), $sformatf(
              "IRQ_STATUS.PATTERN %0d at slot + %0d, one edge after PATTERN_ERR",
              data[IRQ_BIT_PATTERN],
              lag
              ));
      end
      p = rng.range(0, LANES - 1);
      wr(ADDR_PATTERN_ERR, all_lanes());
      wr(ADDR_IRQ_STATUS, 32'h10);
      n = slot_now() + 12;
      env.traffic.inject_error(slot_edge(n), LANES'(1) << p);
      wr_at(ADDR_IRQ_STATUS, 32'h10, slot_edge(n) + 3);
      rd(ADDR_IRQ_STATUS, data);
      check(data[IRQ_BIT_PATTERN], "IRQ_STATUS.PATTERN set on the edge of its clear stays set");
      for (longint lag = 3; lag <= 4; lag++) begin
        p = rng.range(0, LANES - 1);
        wr(ADDR_PATTERN_ERR, all_lanes());
        n = slot_now() + 12;
        env.traffic.inject_error(slot_edge(n), LANES'(1) << p);
        wr_at(ADDR_PATTERN_ERR, 32'h1 << p, slot_edge(n) + lag);
        rd(ADDR_PATTERN_ERR, data);
        check(data[p] == (lag == 3), $sformatf(
              "PATTERN_ERR bit %0d after a clear at slot + %0d: %0d", p, lag, data[p]));
        rd_expect(BASE_PATTERN_COUNT + 4 * p, (lag == 3) ? 1 : 0);
      end
      wr(ADDR_PATTERN, 0);
      wr(ADDR_IRQ_ENABLE, 0);
      wr(ADDR_IRQ_STATUS, 32'h10);
      env.traffic.source = TRAFFIC_FRONTEND;

      // clips from a one-slot burst
      wait_slots(10);
      for (longint lag = 3; lag <= 5; lag++) begin
        wr(ADDR_OVR_STATUS, all_lanes());
        n = slot_now() + 12;
        env.fe.add_burst(slot_edge(n), 1, 3.0);
        rd_at(ADDR_OVR_STATUS, slot_edge(n) + lag, data);
        check((data != 0) == (lag >= 5), $sformatf("OVR_STATUS %08h at slot + %0d", data, lag));
      end
      wr(ADDR_OVR_STATUS, all_lanes());
      n = slot_now() + 12;
      env.fe.add_burst(slot_edge(n), 1, 3.0);
      wr_at(ADDR_OVR_STATUS, all_lanes(), slot_edge(n) + 4);
      rd(ADDR_OVR_STATUS, data);
      check(data != 0, "a clear on the counting edge leaves OVR_STATUS set");
      for (int l = 0; l < LANES; l++) if (data[l]) rd_expect(BASE_OVR_COUNT + 4 * l, 1);
    endtask

    virtual task body();
      default_traffic();
      env.traffic.sync_period = 0;
      hw_reset();
      freeze(1);
      for (int round = 0; round < 2; round++) checker_timing();
      read_status_block();
    endtask
  endclass

  // 9. RESET AND REGISTER ACCESS
  class tic_test_reset_apb extends tic_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("reset_apb", vif, seed);
      watchdog_cycles = 60000;
    endfunction

    // Every specified register against its reset value
    task reset_values();
      rd_expect(ADDR_ID, {16'h5443, 8'(LANES), 8'h10});
      rd_expect(ADDR_CTRL, 0);
      rd_expect(ADDR_STATUS, 32'h0000_0300);
      rd_expect(ADDR_MODE, 0);
      rd_expect(ADDR_APPLY, 0);
      rd_expect(ADDR_TRIM_CTRL, 4);
      rd_expect(ADDR_TRIM_MOVE, 0);
      rd_expect(ADDR_ERR, 0);
      rd_expect(ADDR_IRQ_STATUS, 0);
      rd_expect(ADDR_IRQ_ENABLE, 0);
      rd_expect(ADDR_PATTERN, 0);
      rd_expect(ADDR_PATTERN_ERR, 0);
      peek(ADDR_OVR_STATUS);
      for (int l = 0; l < LANES; l++) begin
        rd_expect(BASE_PATTERN_COUNT + 4 * l, 0);
        peek(BASE_OVR_COUNT + 4 * l);
        rd_expect(BASE_MAP_SINGLE + 4 * l, 32'(l));
        rd_expect(BASE_MAP_DUAL + 4 * l, 32'(l));
        rd_expect(BASE_OFFSET_STAGE + 4 * l, 0);
        rd_expect(BASE_GAIN_STAGE + 4 * l, 0);
        rd_expect(BASE_SKEW_STAGE + 4 * l, 0);
        rd_expect(BASE_ESQ_STAGE + 4 * l, 0);
        rd_expect(BASE_OFFSET + 4 * l, 0);
        rd_expect(BASE_GAIN + 4 * l, 0);
        rd_expect(BASE_SKEW + 4 * l, 0);
        rd_expect(BASE_ESQ + 4 * l, 0);
        rd_expect(BASE_TRIM_STAGE + 4 * l, 64);
        rd_expect(BASE_TRIM_CODE + 4 * l, 64);
        rd_expect(BASE_TRIM_STEP + 4 * l, 2097);
      end
    endtask

    task error_cases();
      int unmapped[$] = '{
          'h0034,
          'h0038,
          'h003C,
          'h0044,
          'h0080,
          'h00FC,
          'h0300,
          'h03FC,
          'h0980,
          'h0A00,
          'h0FFC,
          'h1054,
          'h10FC,
          'h1104,
          'h1FFC
      };
      int read_only[$] = '{
          ADDR_ID,
          ADDR_STATUS,
          BASE_PATTERN_COUNT,
          BASE_OVR_COUNT,
          BASE_ESQ_STAGE + 4,
          BASE_OFFSET,
          BASE_GAIN + 8,
          BASE_SKEW + 12,
          BASE_ESQ + 16,
          BASE_TRIM_CODE + 20
      };
      bit [31:0] data;
      if (LANES < 32) begin
        unmapped.push_back(BASE_PATTERN_COUNT + 4 * LANES);
        unmapped.push_back(BASE_OVR_COUNT + 4 * LANES);
        unmapped.push_back(BASE_MAP_DUAL + 4 * LANES);
        unmapped.push_back(BASE_OFFSET_STAGE + 4 * LANES);
        unmapped.push_back(BASE_TRIM_STEP + 'h7C);
      end
      foreach (unmapped[i]) begin
        rd(unmapped[i], data, 1'b1);
        wr(unmapped[i], rng.next32(), 1'b1);
      end
      foreach (read_only[i]) wr(read_only[i], 32'h0, 1'b1);
      // partial strobes on an ordinary register
      wr_strb(ADDR_IRQ_ENABLE, 32'hFF, 4'b0001, 1'b1);
      wr_strb(BASE_OFFSET_STAGE, 32'h10, 4'b0111, 1'b1);
      wr_strb(ADDR_CTRL, 32'h1, 4'b0000, 1'b1);
      // fields out of range and bits outside the fields
      wr(ADDR_CTRL, 32'h4, 1'b1);
      wr(ADDR_MODE, 32'h4, 1'b1);
      wr(ADDR_APPLY, 32'h8, 1'b1);
      wr(ADDR_APPLY, 32'h201, 1'b1);
      wr(ADDR_TRIM_CTRL, 0, 1'b1);
      wr(ADDR_TRIM_CTRL, 6, 1'b1);
      wr(ADDR_TRIM_CTRL, 7, 1'b1);
      wr(ADDR_TRIM_CTRL, 32'h13, 1'b1);
      wr(ADDR_TRIM_MOVE, 2, 1'b1);
      wr(ADDR_ERR, 32'h40, 1'b1);
      wr(ADDR_IRQ_STATUS, 32'h100, 1'b1);
      wr(ADDR_IRQ_ENABLE, 32'h100, 1'b1);
      wr(ADDR_PATTERN, 3, 1'b1);
      wr(ADDR_PATTERN, 4, 1'b1);
      if (LANES < 32) begin
        wr(ADDR_PATTERN_ERR, 32'h1 << LANES, 1'b1);
        wr(ADDR_OVR_STATUS, 32'h1 << LANES, 1'b1);
      end
      wr(BASE_MAP_DUAL + 4, 32'(LANES), 1'b1);
      wr(BASE_MAP_SINGLE + 4, 32'd0, 1'b1);
      wr(BASE_OFFSET_STAGE + 8, 32'h800, 1'b1);
      wr(BASE_OFFSET_STAGE + 8, 32'hFFFF_F7FF, 1'b1);
      wr(BASE_OFFSET_STAGE + 8, 32'h0001_0000, 1'b1);
      wr(BASE_GAIN_STAGE + 8, 32'h8000, 1'b1);
      wr(BASE_GAIN_STAGE + 8, 32'hFFFE_FFFF, 1'b1);
      wr(BASE_SKEW_STAGE + 8, 32'd31458, 1'b1);
      wr(BASE_SKEW_STAGE + 8, -32'sd31458, 1'b1);
      wr(BASE_SKEW_STAGE + 8, 32'h0000_8000, 1'b1);
      wr(BASE_TRIM_STAGE + 8, 32'd128, 1'b1);
      wr(BASE_TRIM_STEP + 8, 32'd1887, 1'b1);
      wr(BASE_TRIM_STEP + 8, 32'h0001_0000, 1'b1);
      // nothing changed
      rd_expect(ADDR_CTRL, 0);
      rd_expect(ADDR_TRIM_CTRL, 4);
      rd_expect(ADDR_PATTERN, 0);
      rd_expect(BASE_OFFSET_STAGE + 8, 0);
      rd_expect(BASE_SKEW_STAGE + 8, 0);
      rd_expect(BASE_TRIM_STEP + 8, 2097);
      rd_expect(BASE_MAP_DUAL + 4, 1);
      // address bits 1 and 0 are ignored
      rd_expect(ADDR_ID + 3, {16'h5443, 8'(LANES), 8'h10});
      // edge values that are accepted
      wr(BASE_SKEW_STAGE + 8, 32'd31457);
      rd_expect(BASE_ESQ_STAGE + 8, 32'(skew_square_of(31457)));
      wr(BASE_SKEW_STAGE + 8, -32'sd31457);
      rd_expect(BASE_SKEW_STAGE + 8, -32'sd31457);
      wr(BASE_OFFSET_STAGE + 8, 32'hFFFF_F800);
      rd_expect(BASE_OFFSET_STAGE + 8, 32'hFFFF_F800);
      wr(BASE_GAIN_STAGE + 8, 32'hFFFF_8000);
      wr(BASE_TRIM_STEP + 8, 32'd1888);
      wr(BASE_TRIM_STEP + 12, 32'd65535);
      rd_expect(BASE_TRIM_STEP + 12, 32'd65535);
      wr(ADDR_TRIM_CTRL, 1);
      wr(ADDR_TRIM_CTRL, 5);
      wr(ADDR_TRIM_CTRL, 4);
    endtask

    task read_write_random();
      for (int i = 0; i < 40; i++) begin
        int l = rng.range(0, LANES - 1);
        case (rng.range(
            0, 5
        ))
          0: wr(BASE_OFFSET_STAGE + 4 * l, 32'(rng.range(-2048, 2047)));
          1: wr(BASE_GAIN_STAGE + 4 * l, 32'(rng.range(-32768, 32767)));
          2: wr(BASE_SKEW_STAGE + 4 * l, 32'(rng.range(-SKEW_LIMIT, SKEW_LIMIT)));
          3: wr(BASE_TRIM_STAGE + 4 * l, 32'(rng.range(0, 127)));
          4: wr(BASE_TRIM_STEP + 4 * l, 32'(rng.range(1888, 65535)));
          default: wr(ADDR_IRQ_ENABLE, 32'(rng.range(0, 255)) & 32'hAF);
        endcase
        peek(BASE_OFFSET_STAGE + 4 * l);
        peek(BASE_GAIN_STAGE + 4 * l);
        peek(BASE_SKEW_STAGE + 4 * l);
        peek(BASE_ESQ_STAGE + 4 * l);
        peek(BASE_TRIM_STAGE + 4 * l);
        peek(BASE_TRIM_STEP + 4 * l);
      end
      wr(ADDR_IRQ_ENABLE, 0);
    endtask

    // ERR and IRQ_STATUS are write-one-to-clear, irq_o follows the enabled bits
    task w1c_and_irq();
      wr(ADDR_IRQ_STATUS, 32'hF);
      wr(ADDR_ERR, 32'hF);
      freeze(0);
      wr(ADDR_APPLY, 32'h004);
      wr(ADDR_TRIM_MOVE, 1);
      freeze(1);
      rd_expect(ADDR_ERR, 32'h5);
      wr(ADDR_ERR, 32'h1);
      rd_expect(ADDR_ERR, 32'h4);
      wr(ADDR_ERR, 32'h2);
      rd_expect(ADDR_ERR, 32'h4);
      wr(ADDR_ERR, 32'h4);
      rd_expect(ADDR_ERR, 32'h0);

      // no lane map can be written while a switch waits for its sync
      begin
        longint sync_slot = next_sync_slot(slot_now() + 1);
        if (sync_slot - slot_now() < 20) wait_slot(sync_slot + 1);
        sync_slot = next_sync_slot(slot_now() + 1);
        env.fe.schedule_mode(slot_edge(sync_slot), 1'b1, identity_map());
        wr(ADDR_MODE, 32'h3);
        wr(BASE_MAP_DUAL + 4, 32'd1, 1'b1);
        wr(BASE_MAP_SINGLE + 4, 32'd1, 1'b1);
        wait_switch_taken(200);
        check(sb.model.commits[$].slot == sync_slot, "switch taken on its sync slot");
      end
      wait_slots(20);
      rd_expect(ADDR_IRQ_STATUS, 32'h40);
      wait_slots(4);
      check(vif.irq === 1'b0, "irq_o low while SWITCH_DONE is not enabled");
      wr(ADDR_IRQ_ENABLE, 32'h40);
      wait_slots(4);
      check(vif.irq === 1'b1, "irq_o high once SWITCH_DONE is enabled");
      wr(ADDR_IRQ_ENABLE, 32'hBF);
      wait_slots(4);
      check(vif.irq === 1'b0, "irq_o low when the enable is removed");
      wr(ADDR_IRQ_ENABLE, 32'hFF);
      wait_slots(4);
      check(vif.irq === 1'b1, "irq_o high again");
      wr(ADDR_IRQ_STATUS, 32'hBF);
      rd_expect(ADDR_IRQ_STATUS, 32'h40);
      wr(ADDR_IRQ_STATUS, 32'h40);
      rd_expect(ADDR_IRQ_STATUS, 32'h0);
      wait_slots(4);
      check(vif.irq === 1'b0, "irq_o low after W1C");
      wr(ADDR_IRQ_ENABLE, 0);
    endtask

    // Reset in mid-traffic with an apply armed for a sync that never comes and a move in flight
    task reset_with_busy_event();
      bit [31:0] data;
      env.apb.idle_chance = 0.0;
      set_settle(5);
      env.traffic.sync_period = 0;
      stage_random(2, 0);
      wr(BASE_TRIM_STAGE + 4 * 5, 32'd70);
      wr(BASE_TRIM_STAGE + 4 * 6, 32'd58);
      wr(ADDR_TRIM_MOVE, 1);
      wr(ADDR_APPLY, 32'h103);
      model_sync();
      check(sb.model.event_busy && sb.model.apply_pending, "event busy and apply pending");
      rd(ADDR_STATUS, data);
      check(data[2] && data[4], "STATUS shows the pending apply and the busy event");
      hw_reset(3);
      reset_values();
      env.apb.idle_chance = 0.2;
      env.traffic.sync_period = 70;
      freeze(1);
    endtask

    // An access whose setup phase is in the first cycle after rst_ni rises
    task access_after_reset(bit write_op);
      bit err;
      logic [31:0] data;
      longint r;
      env.apb.idle_chance = 0.0;
      @(negedge vif.clk);
      vif.rst_ni = 1'b0;
      repeat (3) @(vif.drv_cb);
      fork
        begin
          if (write_op) env.apb.write(16'(ADDR_IRQ_ENABLE), 32'h5A, err);
          else env.apb.read(16'(ADDR_ID), data, err);
        end
        begin
          @(vif.drv_cb);
          @(negedge vif.clk);
          vif.rst_ni = 1'b1;
        end
      join
      r = sb.model.slot0_edge - 2;
      check(!err, "access after reset completes without error");
      check(env.apb.last_edge == r + 3, $sformatf(
            "access after reset completes at edge r + 3 (r = %0d, completed %0d)",
            r,
            env.apb.last_edge
            ));
      if (!write_op) check(data == {16'h5443, 8'(LANES), 8'h10}, "ID read after reset");
      else begin
        rd_expect(ADDR_IRQ_ENABLE, 32'h5A);
        wr(ADDR_IRQ_ENABLE, 0);
      end
      env.fe.settle = 32'(SETTLE_RESET);
      env.apb.idle_chance = 0.2;
    endtask

    virtual task body();
      default_traffic();
      env.traffic.sync_period = 70;
      env.traffic.gap_chance = 0.02;
      env.apb.idle_chance = 0.2;
      env.apb.idle_max = 3;
      hw_reset();
      reset_values();
      // No window qualifies, so no QUAL_LOSS bit joins the interrupt checks
      wr(ADDR_QUAL_POWER, 32'hFFFF_FFFF);
      error_cases();
      freeze(1);
      read_write_random();
      w1c_and_irq();
      hw_reset(5);
      reset_values();
      freeze(1);
      reset_with_busy_event();
      access_after_reset(1'b0);
      access_after_reset(1'b1);
      wait_slots(30);
      read_status_block();
    endtask
  endclass

  // 10. CALIBRATION RESET
  class tic_test_cal_reset extends tic_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("cal_reset", vif, seed);
      watchdog_cycles = 40000;
    endfunction

    task load_and_move();
      stage_random(LANES, 1, 600, 6000);
      apply_now(3'b111);
      model_sync();
      for (int i = 0; i < 4; i++) begin
        int l = rng.range(1, LANES - 1);
        int code = rng.range(40, 90);
        if (l == LANES / 2) l++;
        if (code == sb.model.code[sb.model.mode][l]) code++;
        wr(BASE_TRIM_STAGE + 4 * l, 32'(code));
        wr(BASE_TRIM_STEP + 4 * l, 32'(rng.range(1900, 3000)));
      end
      wr(ADDR_TRIM_MOVE, 1);
      wait_event_done(100);
    endtask

    task cal_reset(bit with_event, tic_pass_probe pass);
      longint take;
      longint land;
      int count;
      if (with_event) begin
        int moved[$];
        stage_move(moved);
        wr(ADDR_TRIM_MOVE, 1);
        wait_slots(rng.range(0, 6));
        model_sync();
        check(sb.model.event_busy, "trim event busy when the calibration reset is requested");
      end
      flags.clear();
      wr(ADDR_CTRL, 32'h3);
      take = last_apb_slot() + 1;
      wait_slots(2);
      model_sync();
      check(sb.model.event_cal && sb.model.event_strobe_slot == take, $sformatf(
            "calibration reset taken on slot %0d (model %0d)", take, sb.model.event_strobe_slot));
      land = take + 1 + sb.model.settle;
      // beats of slots before the reset carry the old set, unflagged and correctly so
      wait_slot(take + PIPE_LATENCY);
      pass.enable = 1;
      pass.skip_flagged = 1;
      pass.first_edge = -1;
      wait_slot(land + 100);
      model_sync();
      check(sb.model.land_slots[$] == land, $sformatf("cleared set lands on slot %0d", land));
      check(sb.model.commit_of_slot(land) != sb.model.commit_of_slot(land - 1),
            "landing slot uses the cleared snapshot");
      count = flags.flagged_between(slot_edge(take + PIPE_LATENCY), slot_edge(land + PIPE_LATENCY));
      check(longint'(count) == land - take + 1, $sformatf(
            "slots %0d to %0d flagged (%0d flagged beats)", take, land, count));
      check(pass.first_edge >= slot_edge(land + PIPE_LATENCY), $sformatf(
            "first unflagged beat after the reset is the landing slot's or later (%0d)",
            pass.first_edge - sb.model.slot0_edge - PIPE_LATENCY
            ));
      pass.enable = 0;
      for (int l = 0; l < LANES; l++) begin
        rd_expect(BASE_OFFSET + 4 * l, 0);
        rd_expect(BASE_SKEW + 4 * l, 0);
        rd_expect(BASE_TRIM_CODE + 4 * l, 64);
        rd_expect(BASE_TRIM_STEP + 4 * l, 2097);
      end
      rd_expect(ADDR_CTRL, 1);
    endtask

    // A calibration reset taken on the landing slot of a move cancels the landing. Until its own
    // landing it counts as a busy event, so a move is refused and TRIM_BUSY reads 1.
    task cal_on_landing(tic_pass_probe pass);
      longint accept;
      longint land;
      longint cal_land;
      bit [31:0] data;
      int count;
      int moved[$];
      set_settle(5);
      stage_move(moved);
      wait_slots(30);
      wr(ADDR_ERR, 32'hF);
      flags.clear();
      pass.enable = 0;
      wr(ADDR_TRIM_MOVE, 1);
      accept = last_apb_slot();
      land = accept + MOVE_PREP + 1 + 5;
      cal_land = land + 1 + 5;
      wr_at(ADDR_CTRL, 32'h3, slot_edge(land - 1));
      rd(ADDR_STATUS, data);
      check(data[4] && !data[3], $sformatf(
            "STATUS %08h during the calibration reset: TRIM_BUSY, no FREEZE_ACK", data));
      wr(ADDR_TRIM_MOVE, 1);
      check(last_apb_slot() < cal_land, "second move written while the calibration reset is busy");
      rd(ADDR_ERR, data);
      check(data[ERR_MOVE_REFUSED], "move refused while the calibration reset is busy");
      wait_slot(cal_land + 1);
      model_sync();
      check(sb.model.event_strobe_slot == land && sb.model.event_cal, $sformatf(
            "calibration reset taken on the landing slot %0d", land));
      foreach (sb.model.commits[i])
        check(sb.model.commits[i].slot != land, $sformatf("no commit on slot %0d", land));
      check(sb.model.land_slots[$] == cal_land, "only the calibration reset lands");
      check(flags.strobe_edges.size() == 2 && flags.strobe_edges[0] == slot_edge(
            accept + MOVE_PREP + 1) && flags.strobe_edges[1] == slot_edge(land + 1), $sformatf(
            "strobes of the move and the calibration reset (%0d seen)", flags.strobe_edges.size()));
      if (flags.strobe_codes.size() == 2)
        for (int p = 0; p < LANES; p++)
          check(flags.strobe_codes[1][p] == 7'd64, $sformatf("code 64 strobed on lane %0d", p));
      wait_slot(cal_land + 100);
      count = flags.flagged_between(slot_edge(accept + PIPE_LATENCY), slot_edge(cal_land + 60));
      check(count == 7, $sformatf("%0d frames flagged, the calibration reset's S + 2 = 7", count));
      foreach (moved[i]) begin
        rd_expect(BASE_SKEW + 4 * moved[i], 0);
        rd_expect(BASE_TRIM_CODE + 4 * moved[i], 64);
      end
      pass.first_edge = -1;
      pass.enable = 1;
      wait_slots(60);
      pass.enable = 0;
      check(pass.first_edge > 0, "beats compared with 16 x after the cleared set landed");
    endtask

    // An immediate apply written while a calibration reset is busy waits for three free banks
    // after its landing
    task cal_busy_apply();
      longint take;
      longint cal_land;
      bit [31:0] data;
      set_settle(5);
      stage_random(2, 0);
      wait_slots(30);
      wr(ADDR_CTRL, 32'h3);
      take = last_apb_slot() + 1;
      cal_land = take + 1 + 5;
      wr(ADDR_APPLY, 32'h003);
      rd(ADDR_STATUS, data);
      check(data[4] && data[2], $sformatf("STATUS %08h: TRIM_BUSY and APPLY_PENDING", data));
      rd(ADDR_STATUS, data);
      check(!data[4] && data[2], $sformatf(
            "STATUS %08h after the landing: apply still pending, nothing busy", data));
      wait_apply_taken(100);
      check(sb.model.commits[$].slot == cal_land + HOLD_SLOTS, $sformatf(
            "apply taken on slot %0d, 12 after the landing on slot %0d",
            sb.model.commits[$].slot,
            cal_land
            ));
      rd(ADDR_STATUS, data);
      check(!data[2], "apply no longer pending");
    endtask

    // A skew apply waiting for frame sync when a calibration reset is taken is dropped, so the sync
    // before the reset's landing commits nothing and the cleared set lands
    task cal_over_sync_apply();
      longint take;
      longint cal_land;
      longint sync_slot;
      bit [31:0] data;
      set_settle(5);
      stage_random(LANES, 1, 600, 6000);
      wait_slots(30);
      wr(ADDR_ERR, 32'hF);
      wr(ADDR_APPLY, 32'h104);
      rd(ADDR_STATUS, data);
      check(data[2], $sformatf("STATUS %08h: skew apply pending at frame sync", data));
      wr(ADDR_CTRL, 32'h3);
      take = last_apb_slot() + 1;
      cal_land = take + 1 + 5;
      sync_in(3, sync_slot);
      check(sync_slot > take && sync_slot < cal_land, $sformatf(
            "frame sync on slot %0d, between the reset on %0d and its landing on %0d",
            sync_slot,
            take,
            cal_land
            ));
      wait_slot(cal_land + 30);
      model_sync();
      foreach (sb.model.commits[i])
        check(sb.model.commits[i].slot != sync_slot, $sformatf("no commit on slot %0d", sync_slot));
      check(sb.model.land_slots[$] == cal_land, "the calibration reset lands");
      rd(ADDR_ERR, data);
      check(data[ERR_APPLY_REFUSED], $sformatf(
            "ERR %08h: the dropped apply sets APPLY_REFUSED", data));
      rd(ADDR_STATUS, data);
      check(!data[2], $sformatf("STATUS %08h: no apply pending after the reset", data));
      for (int l = 0; l < LANES; l++) rd_expect(BASE_SKEW + 4 * l, 0);
    endtask

    virtual task body();
      tic_pass_probe pass = new();
      longint switch_slot;
      env.mon.add_listener(pass);
      default_traffic();
      env.traffic.sync_period = 90;
      env.traffic.sync_phase  = 17;
      hw_reset();
      freeze(1);
      set_settle(rng.range(2, 5));
      load_and_move();
      cal_reset(0, pass);
      load_and_move();
      cal_reset(1, pass);
      check(pass.failed == 0, $sformatf(
            "%0d unflagged beats after a calibration reset used old coefficients", pass.failed));
      check(pass.compared > 100, $sformatf("%0d beats compared after the resets", pass.compared));
      // the same in dual-input mode
      switch_at_sync(1'b1, identity_map(), switch_slot);
      pass.failed = 0;
      load_and_move();
      cal_reset(1, pass);
      check(pass.failed == 0, "dual-input mode: no unflagged beat with old coefficients");
      env.traffic.sync_period = 0;
      load_and_move();
      cal_on_landing(pass);
      cal_busy_apply();
      cal_over_sync_apply();
      load_and_move();
      cal_on_landing(pass);
      check(pass.failed == 0, "no beat after a cleared set landed differs from 16 x");
      read_status_block();
    endtask
  endclass

  // 11. MODE CONTEXTS
  // Each mode keeps its own working set, codes and steps. Distinct contexts are loaded into both
  // modes, which are then switched back and forth under traffic, at frame sync and at once.
  class tic_test_mode_context extends tic_test;
    int saved_offset[2][LANES];
    int saved_gain[2][LANES];
    int saved_skew[2][LANES];
    int saved_esq[2][LANES];
    int saved_code[2][LANES];
    int saved_step[2][LANES];
    lane_map_t maps[2];
    int switches;
    int worst_flagged;

    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("mode_context", vif, seed);
      watchdog_cycles = 60000;
      switches = 0;
      worst_flagged = 0;
    endfunction

    // A working set, codes and steps for the running mode, apart from the other mode's
    task load_context(int mode);
      int other = 1 - mode;
      for (int l = 0; l < LANES; l++) begin
        int offset = rng.range(-1500, 1500);
        int gain = rng.range(-20000, 20000);
        int skew = rng.range(-20000, 20000);
        if (offset == saved_offset[other][l]) offset++;
        if (skew == saved_skew[other][l]) skew++;
        stage_channel(l, offset, gain, skew);
      end
      wr(ADDR_APPLY, 32'h007);
      wait_apply_taken(100);
      for (int i = 0; i < LANES / 2; i++) begin
        int l = rng.range(0, LANES - 1);
        wr(BASE_TRIM_STEP + 4 * l, 32'(rng.range(1888, 4000)));
        wr(BASE_TRIM_STAGE + 4 * l, 32'(rng.range(44, 84)));
      end
      wr(ADDR_TRIM_MOVE, 1);
      wait_event_done(100);
    endtask

    task read_context(output int offset[LANES], output int gain[LANES], output int skew[LANES],
                      output int esq[LANES], output int code[LANES], output int step[LANES]);
      bit [31:0] data;
      for (int l = 0; l < LANES; l++) begin
        rd(BASE_OFFSET + 4 * l, data);
        offset[l] = sign_extend(data, 12);
        rd(BASE_GAIN + 4 * l, data);
        gain[l] = sign_extend(data, 16);
        rd(BASE_SKEW + 4 * l, data);
        skew[l] = sign_extend(data, 16);
        rd(BASE_ESQ + 4 * l, data);
        esq[l] = int'(data);
        rd(BASE_TRIM_CODE + 4 * l, data);
        code[l] = int'(data);
        rd(BASE_TRIM_STEP + 4 * l, data);
        step[l] = int'(data);
      end
    endtask

    task save_context(int mode);
      read_context(saved_offset[mode], saved_gain[mode], saved_skew[mode], saved_esq[mode],
                   saved_code[mode], saved_step[mode]);
    endtask

    // The restored context reads back as it was saved, and the trim pins carry its codes through
    // the mode's lane map
    task check_restored(int mode);
      int offset[LANES];
      int gain[LANES];
      int skew[LANES];
      int esq[LANES];
      int code[LANES];
      int step[LANES];
      int differing = 0;
      read_context(offset, gain, skew, esq, code, step);
      for (int l = 0; l < LANES; l++) begin
        check(
            offset[l] == saved_offset[mode][l] && gain[l] == saved_gain[mode][l] &&
                skew[l] == saved_skew[mode][l] && esq[l] == saved_esq[mode][l] &&
                code[l] == saved_code[mode][l] && step[l] == saved_step[mode][l],
            $sformatf(
            "mode %0d channel %0d restored (offset %0d/%0d skew %0d/%0d code %0d/%0d step %0d/%0d)",
            mode,
            l,
            offset[l],
            saved_offset[mode][l],
            skew[l],
            saved_skew[mode][l],
            code[l],
            saved_code[mode][l],
            step[l],
            saved_step[mode][l]
            ));
        check(vif.trim_code[maps[mode][l]] == trim_code_t'(saved_code[mode][l]), $sformatf(
              "mode %0d channel %0d: code %0d on lane %0d",
              mode,
              l,
              saved_code[mode][l],
              maps[mode][l]
              ));
        if (offset[l] != saved_offset[1-mode][l] || skew[l] != saved_skew[1-mode][l]) differing++;
      end
      check(differing == LANES, $sformatf(
            "%0d of %0d channels differ from the other mode's context", differing, LANES));
    endtask

    // Switch and count the flagged frames of the switch: the last old-mode slot and slots f to
    // f + 1 + S, with no gap in the input
    task switch_to(int mode, bit at_sync);
      longint switch_slot;
      int count;
      bit [31:0] data;
      longint settle;
      model_sync();
      settle = sb.model.settle;
      wr(ADDR_IRQ_STATUS, 32'h40);
      flags.clear();
      if (at_sync) switch_at_sync(1'(mode), maps[mode], switch_slot);
      else switch_now(1'(mode), maps[mode], switch_slot);
      wait_slot(switch_slot + 1 + settle + 40);
      count = flags.flagged_between(slot_edge(switch_slot - 20 + PIPE_LATENCY),
                                    slot_edge(switch_slot + 40 + PIPE_LATENCY));
      switches++;
      if (count > worst_flagged) worst_flagged = count;
      note($sformatf(
           "switch %0d into mode %0d %s on slot %0d: %0d flagged frames (S = %0d)",
           switches,
           mode,
           at_sync ? "at sync" : "at once",
           switch_slot,
           count,
           settle
           ));
      check(count <= 8, $sformatf("switch flags %0d frames, at most 8", count));
      check(longint'(count) == settle + 3, $sformatf(
            "switch flags %0d frames, S + 3 = %0d", count, settle + 3));
      check(flags.flagged_between(
            slot_edge(
                switch_slot - 1 + PIPE_LATENCY
            ),
            slot_edge(
                switch_slot + 1 + settle + PIPE_LATENCY)
            ) == count, "flagged frames are slots f - 1 to f + 1 + S");
      rd(ADDR_STATUS, data);
      check(data[0] == 1'(mode) && !data[1], $sformatf("STATUS %08h shows mode %0d", data, mode));
      rd(ADDR_IRQ_STATUS, data);
      check(data[IRQ_BIT_SWITCH_DONE], "SWITCH_DONE after the switch");
    endtask

    virtual task body();
      default_traffic();
      env.traffic.sync_period = 48;
      env.traffic.sync_phase  = longint'(rng.range(0, 47));
      hw_reset();
      freeze(1);
      set_settle(5);
      maps[0] = identity_map();
      maps[1] = random_map();
      foreach (saved_offset[m, l]) begin
        saved_offset[m][l] = 0;
        saved_skew[m][l]   = 0;
      end

      // single-input context
      load_context(0);
      save_context(0);
      write_map(1, maps[1]);

      // dual-input context, and a new single-input map while dual runs
      switch_to(1, 1'b1);
      load_context(1);
      save_context(1);
      maps[0] = random_map();
      write_map(0, maps[0]);

      // back and forth
      for (int round = 0; round < 6; round++) begin
        int mode = round % 2 == 0 ? 0 : 1;
        if (round == 4) set_settle(rng.range(1, 4));
        switch_to(mode, round % 4 >= 2);
        check_restored(mode);
        stage_random(2, 0);
      end
      note($sformatf("%0d switches, at most %0d flagged frames per switch", switches, worst_flagged
           ));
    endtask
  endclass

  // 12. SWITCH AND CALIBRATION RESET TIMING
  // SWITCH_DONE is read and cleared at exact edges around f + 2 + S for switches at frame sync and
  // at once, with S from 1 to 5. A calibration reset is then requested while a software move is
  // busy, before and after its strobe, and on a slot ahead of a sync commit, with STATUS read and
  // a move written at exact edges.
  class tic_test_switch_irq_timing extends tic_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("switch_irq_timing", vif, seed);
      watchdog_cycles = 30000;
    endfunction

    // A transfer completing exactly at edge e. Back to back it follows the last transfer by three
    // edges, otherwise the driver needs five.
    task transfer_at(bit write, int addr, bit [31:0] data, longint e, output bit [31:0] rdata);
      bit err;
      logic [31:0] value;
      if (!(edge_now() == env.apb.last_edge && e == edge_now() + 3)) begin
        check(edge_now() < e - 4, $sformatf(
              "transfer at 0x%04h for edge %0d scheduled in time", addr, e));
        wait_edge(e - 4);
      end
      if (write) env.apb.write(16'(addr), data, err);
      else env.apb.read(16'(addr), value, err);
      rdata = value;
      check(!err, $sformatf("transfer at 0x%04h completes without PSLVERR", addr));
      check(env.apb.last_edge == e, $sformatf(
            "transfer at 0x%04h completes at edge %0d (%0d)", addr, e, env.apb.last_edge));
    endtask

    task write_at(int addr, bit [31:0] data, longint e);
      bit [31:0] unused;
      transfer_at(1, addr, data, e, unused);
    endtask

    task read_at(int addr, longint e, output bit [31:0] data);
      transfer_at(0, addr, data, e, data);
    endtask

    // Nothing pending or busy and three free banks, so the next request starts from a calm ring
    task settle_ring();
      model_sync();
      for (int i = 0; i < 200; i++) begin
        if (!sb.model.event_busy && !sb.model.cal_pending && !sb.model.apply_pending &&
            !sb.model.switch_pending && sb.model.switch_done_slots.size() == 0 &&
            sb.model.free_count(
                slot_now()
            ) == 3 && slot_now() - sb.model.commits[$].slot > HOLD_SLOTS)
          break;
        @(vif.drv_cb);
        model_sync();
      end
      check(!sb.model.event_busy && sb.model.free_count(slot_now()) == 3, "ring settles");
    endtask

    // One switch with one probe transfer at an edge around the SWITCH_DONE edge
    task switch_case(bit at_sync, int settle, int variant);
      bit dual = 1'(rng.range(0, 1));
      bit [31:0] data;
      longint f;
      longint done_edge;
      longint probe;
      int shift;
      set_settle(settle);
      wr(ADDR_IRQ_STATUS, 32'hFF);
      settle_ring();

      // the immediate switch waits for the bank held by an immediate apply
      if (at_sync) begin
        sync_in(16, f);
        env.fe.schedule_mode(slot_edge(f), dual, identity_map());
        wr(ADDR_MODE, {30'b0, 1'b1, dual});
      end else begin
        wr(ADDR_APPLY, 32'h001);
        wait_apply_taken(40);
        f = sb.model.commits[$].slot + HOLD_SLOTS;
        env.fe.schedule_mode(slot_edge(f), dual, identity_map());
        wr(ADDR_MODE, {30'b0, 1'b0, dual});
      end

      // probe read or clear, then a read three edges later
      done_edge = slot_edge(f + 2 + longint'(settle));
      shift = variant % 3;
      probe = done_edge + longint'(shift) - 1;
      if (variant < 3) begin
        read_at(ADDR_IRQ_STATUS, probe, data);
        check(data[IRQ_BIT_SWITCH_DONE] == (probe > done_edge), $sformatf(
              "%s switch on slot %0d, S %0d: SWITCH_DONE %0d read at edge f + %0d",
              at_sync ? "sync" : "immediate",
              f,
              settle,
              data[IRQ_BIT_SWITCH_DONE],
              probe - slot_edge(
                  f
              )
              ));
        read_at(ADDR_IRQ_STATUS, probe + 3, data);
        check(data[IRQ_BIT_SWITCH_DONE], $sformatf(
              "%s switch, S %0d: SWITCH_DONE read at edge f + %0d",
              at_sync ? "sync" : "immediate",
              settle,
              probe + 3 - slot_edge(
                  f
              )
              ));
      end else begin
        probe = done_edge + longint'(variant) - 3;
        write_at(ADDR_IRQ_STATUS, 32'h40, probe);
        read_at(ADDR_IRQ_STATUS, probe + 3, data);
        check(data[IRQ_BIT_SWITCH_DONE] == (probe == done_edge), $sformatf(
              "%s switch, S %0d: SWITCH_DONE %0d after a clear at edge f + %0d",
              at_sync ? "sync" : "immediate",
              settle,
              data[IRQ_BIT_SWITCH_DONE],
              probe - slot_edge(
                  f
              )
              ));
      end
      check(sb.model.commits[$].switched && sb.model.commits[$].slot == f, $sformatf(
            "model takes the switch on slot %0d (%0d)", f, sb.model.commits[$].slot));
      wr(ADDR_IRQ_STATUS, 32'hFF);
    endtask

    // STATUS read at edge e against the spec timeline: busy while a move is busy before the cancel
    // slot, or from the calibration reset's slot until its landing
    task check_status(bit [31:0] data, longint e, longint move_end, longint take, longint land,
                      string what);
      longint shown = e - slot0() - 2;
      bit busy = shown < move_end || (shown >= take && shown < land);
      check(data[4] == busy && data[3] == !busy, $sformatf(
            "%s: STATUS %03h at edge of slot %0d, TRIM_BUSY %0d expected (move busy to slot %0d, reset on slots %0d to %0d)",
            what,
            data[10:0],
            shown + 2,
            busy,
            move_end,
            take,
            land
            ));
    endtask

    function longint slot0();
      return sb.model.slot0_edge;
    endfunction

    // A calibration reset while a software move is busy, written before its strobe slot or between
    // strobe and landing. A move written three edges after the request is refused.
    task cal_during_move(bit strobed);
      int settle = rng.range(1, 5);
      longint move_edge;
      longint cal_edge;
      longint take;
      longint land;
      longint move_land;
      bit [31:0] data;
      int strobes;
      bit moved;
      longint probe;
      int staged[$];
      set_settle(settle);
      stage_move(staged);
      wr(ADDR_ERR, 32'hF);
      settle_ring();
      flags.clear();
      move_edge = edge_now() + 6;
      write_at(ADDR_TRIM_MOVE, 1, move_edge);
      move_land = move_edge - slot0() + MOVE_PREP + 1 + longint'(settle);
      cal_edge  = strobed ? move_edge + MOVE_PREP + longint'(rng.range(1, settle)) : move_edge + 3;
      write_at(ADDR_CTRL, 32'h3, cal_edge);
      take  = cal_edge - slot0() + 1;
      land  = take + 1 + longint'(settle);
      // a second move only where the reset is still busy on the slot before it
      moved = 1;
      if (rng.range(0, 1) == 1) begin
        write_at(ADDR_TRIM_MOVE, 1, cal_edge + 3);
        read_at(ADDR_STATUS, cal_edge + 6, data);
        check_status(data, cal_edge + 6, take, take, land, "after the request");
      end else begin
        read_at(ADDR_STATUS, cal_edge + 3, data);
        check_status(data, cal_edge + 3, take, take, land, "after the request");
        moved = cal_edge + 5 - slot0() < land;
        if (moved) write_at(ADDR_TRIM_MOVE, 1, cal_edge + 6);
      end
      probe = slot_edge(land) + longint'(rng.range(1, 3));
      if (probe != env.apb.last_edge + 3 && probe < env.apb.last_edge + 5)
        probe = env.apb.last_edge + 5;
      read_at(ADDR_STATUS, probe, data);
      check_status(data, probe, take, take, land, "around the landing");
      wait_slot(land + 4);
      model_sync();
      rd(ADDR_ERR, data);
      check(data[ERR_MOVE_REFUSED] == moved, $sformatf(
            "MOVE_REFUSED %0d, a move written while the calibration reset is busy %0d",
            data[ERR_MOVE_REFUSED],
            moved
            ));
      check(sb.model.event_cal && sb.model.event_strobe_slot == take, $sformatf(
            "model takes the calibration reset on slot %0d (%0d)", take, sb.model.event_strobe_slot
            ));
      // an unstrobed move would have landed where the reset lands
      if (move_land != land)
        foreach (sb.model.commits[i])
          check(sb.model.commits[i].slot != move_land, $sformatf(
                "no landing commit of the cancelled move on slot %0d", move_land));
      strobes = flags.strobe_edges.size();
      check(strobes == (strobed ? 2 : 1) && strobes > 0 && flags.strobe_edges[$] == slot_edge(
            take + 1), $sformatf(
            "%s move: %0d strobes seen, the reset's strobe on slot %0d",
            strobed ? "strobed" : "unstrobed",
            strobes,
            take
            ));
      wait_event_done(40);
      wr(ADDR_ERR, 32'hF);
    endtask

    // A calibration reset whose first eligible slot carries a sync commit, with or without a busy
    // move to cancel, waits for the next slot
    task cal_on_sync(bit with_move, bit with_switch);
      int settle = with_move ? rng.range(3, 5) : rng.range(1, 5);
      bit dual = 1'(rng.range(0, 1));
      longint sync_slot;
      longint cal_edge;
      longint move_end;
      longint take;
      longint land;
      bit [31:0] data;
      int staged[$];
      set_settle(settle);
      if (with_move) stage_move(staged);
      settle_ring();
      flags.clear();
      // A move is refused while an apply is pending, so the sync apply is written after it
      sync_in(24, sync_slot);
      if (with_switch) begin
        env.fe.schedule_mode(slot_edge(sync_slot), dual, identity_map());
        wr(ADDR_MODE, {30'b0, 1'b1, dual});
      end
      cal_edge = slot_edge(sync_slot - 1);
      move_end = -1;
      if (with_move) begin
        write_at(ADDR_TRIM_MOVE, 1, cal_edge - 6);
        move_end = sync_slot - 7 + MOVE_PREP + 1 + longint'(settle);
        if (move_end > sync_slot) move_end = sync_slot;
      end
      if (!with_switch) write_at(ADDR_APPLY, 32'h101, cal_edge - 3);
      write_at(ADDR_CTRL, 32'h3, cal_edge);
      take = sync_slot + 1;
      land = take + 1 + longint'(settle);
      // with a move, the read shows the sync slot, where the move is cancelled and nothing is busy
      if (with_move || rng.range(0, 1) == 1) read_at(ADDR_STATUS, cal_edge + 3, data);
      else read_at(ADDR_STATUS, cal_edge + 5, data);
      check_status(data, env.apb.last_edge, move_end, take, land, "calibration reset at sync");
      if (env.apb.last_edge + 2 - slot0() < land)
        write_at(ADDR_TRIM_MOVE, 1, env.apb.last_edge + 3);
      wait_slot(land + 4);
      model_sync();
      check(sb.model.commit_of_slot(sync_slot) != sb.model.commit_of_slot(sync_slot - 1
            ) && sb.model.commit_of_slot(land) != sb.model.commit_of_slot(land - 1), $sformatf(
            "model commits on the sync slot %0d and the landing %0d", sync_slot, land));
      check(sb.model.event_cal && sb.model.event_strobe_slot == take, $sformatf(
            "model takes the calibration reset on slot %0d (%0d)", take, sb.model.event_strobe_slot
            ));
      check(flags.strobe_edges.size() >= 1 && flags.strobe_edges[$] == slot_edge(take + 1),
            $sformatf("calibration reset strobe on slot %0d", take));
      if (with_switch)
        check(flags.strobe_edges.size() >= 2 && flags.strobe_edges[$-1] == slot_edge(sync_slot + 1),
              "switch and calibration reset strobes on consecutive slots");
      rd(ADDR_IRQ_STATUS, data);
      wr(ADDR_IRQ_STATUS, 32'hFF);
      wr(ADDR_ERR, 32'hF);
    endtask

    virtual task body();
      int order[5];
      default_traffic();
      env.traffic.sync_period = 0;
      hw_reset();
      freeze(1);
      wr(ADDR_IRQ_ENABLE, 32'h40);
      foreach (order[i]) order[i] = i + 1;
      for (int i = 4; i > 0; i--) begin
        int j = rng.range(0, i);
        int t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
      foreach (order[i])
        for (int variant = 0; variant < 5; variant++) begin
          switch_case(1'b1, order[i], (variant + i) % 5);
          switch_case(1'b0, order[i], (variant + i + 2) % 5);
        end
      for (int i = 0; i < 3; i++) begin
        cal_during_move(1'b0);
        cal_during_move(1'b1);
      end
      cal_on_sync(1'b0, 1'b0);
      cal_on_sync(1'b1, 1'b0);
      cal_on_sync(1'b0, 1'b1);
      cal_on_sync(1'b1, 1'b1);
      read_status_block();
    endtask
  endclass

  // 13. STAGING AND TRIM EVENTS ON EXACT EDGES
  // Keeps the pin sample of every cycle with trim_update high
  class tic_strobe_probe extends tic_pin_listener;
    pin_sample_t strobes[$];

    virtual function void observe(pin_sample_t sample);
      if (sample.trim_update === 1'b1) strobes.push_back(sample);
    endfunction
  endclass

  class tic_test_stage_edges extends tic_test;
    tic_strobe_probe strobe_probe;
    int sync_rounds;
    int move_rounds;

    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("stage_edges", vif, seed);
      watchdog_cycles = 80000;
    endfunction

    function int spec_esq(int d);
      return int'((longint'(d) * longint'(d) + 16384) >>> 15);
    endfunction

    // Field 0 is the offset, 1 the gain and 2 the fine skew
    function int model_work(int field, int l);
      int m = sb.model.mode;
      case (field)
        0: return sb.model.work[m].offset[l];
        1: return sb.model.work[m].gain[l];
        default: return sb.model.work[m].skew[l];
      endcase
    endfunction

    function int model_stage(int field, int l);
      case (field)
        0: return sb.model.stage.offset[l];
        1: return sb.model.stage.gain[l];
        default: return sb.model.stage.skew[l];
      endcase
    endfunction

    function int stage_address(int field, int l);
      case (field)
        0: return BASE_OFFSET_STAGE + 4 * l;
        1: return BASE_GAIN_STAGE + 4 * l;
        default: return BASE_SKEW_STAGE + 4 * l;
      endcase
    endfunction

    function int random_value(int field);
      case (field)
        0: return rng.range(-2048, 2047);
        1: return rng.range(-32768, 32767);
        default: return rng.range(-SKEW_LIMIT, SKEW_LIMIT);
      endcase
    endfunction

    function int commit_index_at(longint slot);
      foreach (sb.model.commits[i]) if (sb.model.commits[i].slot == slot) return i;
      return -1;
    endfunction

    // SYNC APPLY WITH A STAGING WRITE NEAR THE SYNC SLOT
    // The staging write completes at edge n + delta of sync slot n. The commit takes it for a
    // delta of -1 or 0 and leaves it in staging for +1.
    task sync_apply_edge(int field, int delta);
      int work_base[3] = '{BASE_OFFSET, BASE_GAIN, BASE_SKEW};
      int width[3] = '{12, 16, 16};
      string field_name[3] = '{"OFFSET", "GAIN", "SKEW"};
      int lane = rng.range(0, LANES - 1);
      bit [2:0] fields = 3'(rng.range(1, 7)) | (3'b001 << field);
      longint sync_slot;
      int old_value;
      int value;
      int want;
      int index;
      bit [31:0] data;

      stage_random(rng.range(1, 3), 1);
      model_sync();
      old_value = model_stage(field, lane);
      value = random_value(field);
      while (value == old_value || value == model_work(field, lane)) value = random_value(field);
      wr(ADDR_APPLY, {23'b0, 1'b1, 5'b0, fields});
      sync_in(16, sync_slot);
      wr_at(stage_address(field, lane), 32'(value), slot_edge(sync_slot + longint'(delta)));
      wait_apply_taken(100);

      index = commit_index_at(sync_slot);
      check(
          index >= 0 && sb.model.commits[index].source == "sync" &&
              sb.model.commits[index].applied == fields,
          $sformatf("sync apply %b committed on sync slot %0d", fields, sync_slot));
      want = (delta <= 0) ? value : old_value;
      check(model_work(field, lane) == want, $sformatf(
            "model %s[%0d] is %0d after a staging write at sync slot + (%0d), expected %0d",
            field_name[field],
            lane,
            model_work(
                field, lane
            ),
            delta,
            want
            ));
      rd(work_base[field] + 4 * lane, data);
      check(sign_extend(data, width[field]) == want, $sformatf(
            "%s[%0d] reads %0d after a staging write at sync slot + (%0d), expected %0d (new %0d, old %0d)",
            field_name[field],
            lane,
            sign_extend(
                data, width[field]
            ),
            delta,
            want,
            value,
            old_value
            ));
      if (field == 2) begin
        rd(BASE_ESQ + 4 * lane, data);
        check(int'(data) == spec_esq(want), $sformatf(
              "ESQ[%0d] reads %0d after a skew staging write at sync slot + (%0d), expected %0d",
              lane,
              int'(data),
              delta,
              spec_esq(
                  want
              )
              ));
      end
      peek(stage_address(field, lane));
      read_working_set(2);
      sync_rounds++;
    endtask

    // SOFTWARE MOVE WITH WRITES DURING ITS PREPARATION
    function int movable_lane();
      int l = rng.range(1, LANES - 1);
      if (l == LANES / 2) l++;
      return l;
    endfunction

    function int nearby_code(int code);
      int c = code + (rng.chance(0.5) ? rng.range(1, 3) : -rng.range(1, 3));
      if (c < 8) c = code + 2;
      if (c > 119) c = code - 2;
      return c;
    endfunction

    // Variant bit 0 picks which write comes first, and variants 2, 3 and 5 delay the first write
    // from k + 3 to k + 4. Variants 4 and 5 put a skew staging write first.
    task move_edge(int variant);
      int mode;
      int map[LANES];
      int code_then[LANES];
      int stage_then[LANES];
      int step_then[LANES];
      int skew_then[LANES];
      bit moved[LANES];
      int held[LANES];
      int want_skew;
      int moved_count;
      int code_lane;
      int new_code;
      int step_lane;
      int new_step;
      int kinds[3];
      bit late;
      longint k;
      longint strobe;
      longint land;
      int index;
      bit [31:0] data;

      set_settle(rng.range(1, 5));
      for (int i = rng.range(1, 4); i > 0; i--) begin
        int l = movable_lane();
        model_sync();
        wr(BASE_TRIM_STAGE + 4 * l, 32'(nearby_code(sb.model.code[sb.model.mode][l])));
      end
      wait_slots(24);
      model_sync();

      // State at acceptance. Nothing changes it while calibration is frozen and no request waits.
      mode = sb.model.mode;
      moved_count = 0;
      for (int l = 0; l < LANES; l++) begin
        map[l] = sb.model.lane_map[mode][l];
        code_then[l] = sb.model.code[mode][l];
        stage_then[l] = sb.model.trim_stage[l];
        step_then[l] = sb.model.step[mode][l];
        skew_then[l] = sb.model.work[mode].skew[l];
        moved[l] = stage_then[l] != code_then[l];
        held[l] = skew_then[l];
        if (moved[l]) begin
          longint d = longint'(skew_then[l]) -
              (longint'(stage_then[l]) - longint'(code_then[l])) * longint'(step_then[l]);
          if (d > longint'(SKEW_LIMIT)) d = longint'(SKEW_LIMIT);
          if (d < -longint'(SKEW_LIMIT)) d = -longint'(SKEW_LIMIT);
          held[l] = int'(d);
          moved_count++;
        end
      end
      check(moved_count > 0 && !sb.model.event_busy && !sb.model.apply_pending,
            "a software move is staged on an idle block");

      // writes after acceptance, on a moved channel for even variants
      code_lane = movable_lane();
      step_lane = movable_lane();
      if (variant % 2 == 0) begin
        foreach (moved[l]) if (moved[l]) code_lane = l;
      end
      if (variant % 2 == 0 || rng.chance(0.5)) begin
        foreach (moved[l]) if (moved[l]) step_lane = l;
      end
      new_code = nearby_code(stage_then[code_lane]);
      while (new_code == stage_then[code_lane] || new_code == code_then[code_lane])
        new_code = nearby_code(new_code);
      new_step = rng.range(1888, 4095);
      if (new_step == step_then[step_lane]) new_step++;
      case (variant)
        0, 2: kinds = '{0, 1, 2};
        1, 3: kinds = '{1, 0, 2};
        4: kinds = '{2, 0, 1};
        default: kinds = '{2, 1, 0};
      endcase
      late = variant == 2 || variant == 3 || variant == 5;

      strobe_probe.strobes.delete();
      flags.clear();
      wr_at(ADDR_TRIM_MOVE, 32'h1, edge_now() + 6);
      k = last_apb_slot();

      // The first write goes back to back with the move and completes at k + 3, or one cycle
      // later at k + 4 after waiting for the falling edge.
      if (late) @(negedge vif.clk);
      foreach (kinds[i]) begin
        case (kinds[i])
          0: wr(BASE_TRIM_STAGE + 4 * code_lane, 32'(new_code));
          1: wr(BASE_TRIM_STEP + 4 * step_lane, 32'(new_step));
          default: wr(BASE_SKEW_STAGE + 4 * rng.range(0, LANES - 1), 32'(random_value(2)));
        endcase
        if (i == 0)
          check(last_apb_slot() == k + 3 + (late ? 1 : 0), $sformatf(
                "first write during preparation at slot %0d (move at %0d)", last_apb_slot(), k));
      end
      model_sync();
      check(sb.model.event_accept_slot == k, $sformatf("move accepted at slot %0d", k));
      wait_event_done(100);

      // strobe
      strobe = sb.model.event_strobe_slot;
      land   = strobe + 1 + sb.model.settle;
      check(strobe == k + MOVE_PREP, $sformatf(
            "move strobed on slot %0d, expected %0d", strobe, k + MOVE_PREP));
      check(strobe_probe.strobes.size() == 1 && strobe_probe.strobes[0].edge_count == slot_edge(
            strobe + 1), $sformatf(
            "one trim_update, at the edge after strobe slot %0d (%0d seen)",
            strobe,
            strobe_probe.strobes.size()
            ));
      if (strobe_probe.strobes.size() > 0) begin
        for (int l = 0; l < LANES; l++) begin
          int want_code = moved[l] ? stage_then[l] : code_then[l];
          int seen = int'(strobe_probe.strobes[0].trim_code[map[l]]);
          check(seen == want_code, $sformatf(
                "trim_code of channel %0d (lane %0d) at the strobe is %0d, expected %0d",
                l,
                map[l],
                seen,
                want_code
                ));
        end
      end

      // landing commit and frame
      index = commit_index_at(land);
      check(index >= 0 && sb.model.commits[index].landed, $sformatf(
            "landing commit on slot %0d", land));
      check(sb.model.commit_of_slot(land) != sb.model.commit_of_slot(land - 1),
            "landing slot uses a new snapshot");
      for (int l = 0; l < LANES; l++) begin
        if (moved[l])
          check(sb.model.event_skew[l] == held[l] && sb.model.event_esq[l] == spec_esq(held[l]),
                $sformatf(
                "model holds %0d for channel %0d, expected %0d", sb.model.event_skew[l], l, held[l]
                ));
      end
      wait_slot(land + PIPE_LATENCY + 2);
      model_sync();
      check(sb.mismatches == 0, $sformatf(
            "output frames through landing slot %0d match the model", land));
      check(flags.flagged_beats == 0, "a software move flags no frame");

      // working set and codes after the landing
      for (int l = 0; l < LANES; l++) begin
        want_skew = moved[l] ? held[l] : skew_then[l];
        rd(BASE_SKEW + 4 * l, data);
        check(sign_extend(data, 16) == want_skew, $sformatf(
              "SKEW[%0d] reads %0d after the landing, expected %0d (moved %0d)",
              l,
              sign_extend(
                  data, 16
              ),
              want_skew,
              moved[l]
              ));
        rd(BASE_ESQ + 4 * l, data);
        check(
            int'(data) == spec_esq(want_skew), $sformatf(
            "ESQ[%0d] reads %0d after the landing, expected %0d", l, int'(data), spec_esq(want_skew)
            ));
        rd(BASE_TRIM_CODE + 4 * l, data);
        check(int'(data) == (moved[l] ? stage_then[l] : code_then[l]), $sformatf(
              "TRIM_CODE[%0d] reads %0d after the landing", l, int'(data)));
      end
      rd(BASE_TRIM_STEP + 4 * step_lane, data);
      check(int'(data) == new_step, $sformatf(
            "TRIM_STEP[%0d] reads %0d, expected %0d", step_lane, int'(data), new_step));
      rd(BASE_TRIM_STAGE + 4 * code_lane, data);
      check(int'(data) == new_code, $sformatf(
            "TRIM_STAGE[%0d] reads %0d, expected %0d", code_lane, int'(data), new_code));
      move_rounds++;
    endtask

    task rounds(int sync_count, int move_count);
      for (int i = 0; i < sync_count; i++) sync_apply_edge((i / 3) % 3, (i % 3) - 1);
      for (int i = 0; i < move_count; i++) move_edge(i % 6);
      apply_now(3'b100);
      read_working_set(LANES);
    endtask

    virtual task body();
      longint switch_slot;
      strobe_probe = new();
      env.mon.add_listener(strobe_probe);
      sync_rounds = 0;
      move_rounds = 0;
      default_traffic();
      env.traffic.sync_period = 0;
      env.apb.idle_chance = 0.0;
      hw_reset();
      freeze(1);
      stage_random(LANES, 1);
      apply_now(3'b111);
      rounds(27, 12);
      switch_at_sync(1'b1, random_map(), switch_slot);
      wait_slots(20);
      stage_random(LANES, 1);
      apply_now(3'b111);
      rounds(18, 6);
      check(sync_rounds == 45 && move_rounds == 18, "every timed sequence ran");
      read_status_block();
    endtask
  endclass

  // CALIBRATION PLANE

  // Records the plane's view of the output stream: per slot, valid, discontinuity, clip flags and
  // the samples, for slots first to last
  class tic_tap_probe extends tic_pin_listener;
    longint slot0_edge;
    longint first;
    longint last;
    bit valid[longint];
    bit disc[longint];
    bit [LANES-1:0] clip[longint];
    logic [TDATA_W-1:0] data[longint];

    function new();
      first = 0;
      last  = -1;
    endfunction

    function void arm(longint slot0, longint from_slot, longint to_slot);
      slot0_edge = slot0;
      first = from_slot;
      last = to_slot;
      valid.delete();
      disc.delete();
      clip.delete();
      data.delete();
    endfunction

    virtual function void observe(pin_sample_t sample);
      longint n = sample.edge_count - slot0_edge - longint'(LATENCY);
      if (sample.rst_ni !== 1'b1 || n < first || n > last) return;
      valid[n] = sample.tvalid === 1'b1;
      disc[n]  = sample.tuser[LANES] === 1'b1;
      clip[n]  = sample.tuser[LANES-1:0];
      data[n]  = sample.tdata;
    endfunction

    function int z(longint n, int l);
      return int'($signed(data[n][16*l+:16]));
    endfunction

    // Eligibility of slot n for the lanes lo to hi
    function bit eligible(longint n, int lo, int hi);
      if (!valid[n] || disc[n]) return 0;
      for (longint m = n - 1; m <= n + 1; m++)
      for (int l = lo; l <= hi; l++) if (clip.exists(m) && clip[m][l]) return 0;
      return 1;
    endfunction
  endclass

  class tic_cal_test extends tic_test;
    function new(string test_name, virtual tic_tb_if vif, longint unsigned seed);
      super.new(test_name, vif, seed);
      watchdog_cycles = 400000;
    endfunction

    function int channels();
      return (sb.model.mode != 0) ? LANES / 2 : LANES;
    endfunction

    task set_est(bit enable, int beta_k = 8, int block_log2 = 13, bit recursive = 0,
                 int est_ref = 0);
      wr(ADDR_EST_CTRL, {
         7'b0, enable, 3'b0, 5'(est_ref), 3'b0, 5'(block_log2), 2'b0, 5'(beta_k), recursive});
    endtask

    task set_og(int offset_shift, int gain_shift, int ramp = 9);
      wr(ADDR_OG_GAIN, {12'b0, 4'(ramp), 4'b0, 4'(gain_shift), 4'b0, 4'(offset_shift)});
    endtask

    // OG_COUNT against the model's loop counts of the running mode
    task check_loop_count(string tag, output int count[2]);
      bit [31:0] data;
      int m;
      rd(ADDR_OG_COUNT, data);
      model_sync();
      m = sb.model.view_mode;
      for (int g = 0; g < 2; g++) begin
        count[g] = int'(data[16*g+:16]);
        check(count[g] == sb.model.loop_count[m][g], $sformatf(
              "%s: OG_COUNT group %0d reads %0d, the model counts %0d",
              tag,
              g,
              count[g],
              sb.model.loop_count[m][g]
              ));
      end
    endtask

    // Wait for count more window decisions of the model
    task wait_decisions(int count);
      int start;
      model_sync();
      start = sb.model.decisions;
      while (sb.model.decisions < start + count) begin
        wait_slots(16);
        model_sync();
      end
    endtask

    // Wait until a window that starts after the given slot has been decided
    task wait_window_after(longint slot);
      model_sync();
      while (sb.model.last_decision == null || sb.model.last_decision.first <= slot) begin
        wait_slots(16);
        model_sync();
      end
    endtask

    task read_working_set_all();
      for (int l = 0; l < LANES; l++) begin
        peek(BASE_OFFSET + 4 * l);
        peek(BASE_GAIN + 4 * l);
        peek(BASE_SKEW + 4 * l);
        peek(BASE_ESQ + 4 * l);
      end
    endtask

    task read_offsets_gains(output int offset[LANES], output int gain[LANES]);
      bit [31:0] data;
      for (int l = 0; l < LANES; l++) begin
        rd(BASE_OFFSET + 4 * l, data);
        offset[l] = int'(data);
        rd(BASE_GAIN + 4 * l, data);
        gain[l] = int'(data);
      end
    endtask

    // Offsets and gains read while frozen, so that every word comes from the same window. Freeze
    // is set after a window's event and before the next decision, because freeze drops the
    // write-backs still in flight and would leave a partial update.
    task read_stable(output int offset[LANES], output int gain[LANES]);
      wait_decisions(1);
      wait_slot(sb.model.last_decision.last + EVENT_EDGE + 1);
      freeze(1);
      read_offsets_gains(offset, gain);
      freeze(0);
    endtask

    task read_plane_status();
      peek(ADDR_QUAL_STATUS);
      peek(ADDR_QUAL_COUNT);
      peek(ADDR_EST_STATUS);
      peek(ADDR_ERR);
      peek(ADDR_IRQ_STATUS);
    endtask

    // Take a snapshot and read every word of it back
    task snapshot_all(output longint value[6][LANES]);
      bit [31:0] data;
      wr(ADDR_SNAPSHOT, 1);
      for (int q = 0; q < 6; q++)
        for (int l = 0; l < LANES; l++) begin
          longint word[3];
          for (int w = 0; w < 3; w++) begin
            rd(BASE_SNAP + 'h200 * q + 16 * l + 4 * w, data);
            word[w] = longint'(data);
          end
          value[q][l] = (word[2] << 32) | (word[1] << 16) | word[0];
          if (q == 4 && word[2][31]) value[q][l] = value[q][l] | (64'hFFFF << 48);
        end
    endtask

    // Capture 8192 samples per group of the present stream and measure the interleaving spurs
    task measure_spurs(string tag, output real worst_offset[2], output real worst_image[2],
                       output int status);
      tic_capture capture = new();
      bit dual = sb.model.mode != 0;
      string path;
      void'($system({"mkdir -p ", run_dir()}));
      env.mon.add_listener(capture);
      capture.arm(8192 / channels(), dual);
      capture.wait_done();
      path = $sformatf("%s/%s_%0d_%0d_%s.txt", run_dir(), name, LANES, seed, tag);
      check(capture.write_file(path), {"capture file written: ", path});
      status = 0;
      for (int g = 0; g < 2; g++) begin
        worst_offset[g] = -400.0;
        worst_image[g]  = -400.0;
      end
      for (int g = 0; g < (dual ? 2 : 1); g++) begin
        string out_path = {path, $sformatf(".g%0d.out", g)};
        string line;
        int file;
        int result = $system(
            $sformatf(
                "OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 python3 dv/python/tic_spectrum.py %s --group %0d --limit -70 > %s 2>&1",
                path,
                g,
                out_path
            )
        );
        if (result != 0) status = result;
        file = $fopen(out_path, "r");
        if (file == 0) begin
          status = -1;
          continue;
        end
        while ($fgets(
            line, file
        ) > 0) begin
          real   freq;
          real   level;
          string verdict;
          string label;
          if ($sscanf(line, "%f fs %f dBc %s %s", freq, level, verdict, label) == 4) begin
            if (label == "offset" && level > worst_offset[g]) worst_offset[g] = level;
            if (label == "image" && level > worst_image[g]) worst_image[g] = level;
          end
          if (line.len() > 15 && line.substr(0, 14) == "spectrum: ERROR") $write("%s", line);
        end
        $fclose(file);
        note($sformatf(
             "%s group %0d: worst offset spur %0.2f dBc, worst image spur %0.2f dBc",
             tag,
             g,
             worst_offset[g],
             worst_image[g]
             ));
      end
    endtask

    task quiet_mismatch(real gain_max, real offset_max);
      env.fe.randomize_mismatch(0.0, gain_max, offset_max, 0.0);
    endtask

    task tone_inputs(real amp);
      env.fe.set_silence(0);
      env.fe.set_silence(1);
      env.fe.add_tone(0, amp, 0.0731, 0.4);
      env.fe.add_tone(1, amp * 0.9, 0.0833, 1.3);
    endtask

    task switch_mode_now(int target);
      longint switch_slot;
      switch_now(1'(target), identity_map(), switch_slot);
      note($sformatf("mode %0d from slot %0d", target, switch_slot));
    endtask
  endclass

  // 14. OFFSET AND GAIN LOOPS
  // Offsets within 16 LSB and gains within 2% converge on a tone, in both modes. The working set is
  // read back and compared with the model, the converged values with the front end's mismatch,
  // and the spurs at k fs/K and at the images are measured. +OFFSET_SHIFT, +GAIN_SHIFT and +OG_RAMP
  // set OG_GAIN, and +WINDOWS the windows decided in each mode before the accuracy checks.
  class tic_test_og_loops extends tic_cal_test;
    int offset_shift;
    int gain_shift;
    int og_ramp;
    int windows;

    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("og_loops", vif, seed);
      offset_shift = 1;
      gain_shift = 1;
      og_ramp = 9;
      windows = 200;
      void'($value$plusargs("OFFSET_SHIFT=%d", offset_shift));
      void'($value$plusargs("GAIN_SHIFT=%d", gain_shift));
      void'($value$plusargs("OG_RAMP=%d", og_ramp));
      void'($value$plusargs("WINDOWS=%d", windows));
      watchdog_cycles = 200000 + 1024 * longint'(windows);
    endfunction

    // First loop count n at which both loop shifts max(S, min(l, OG_RAMP)) are at least 4, from
    // which the loops run one window late, or -1 when they never do
    function int first_late_count();
      for (int n = 0; n < 65535; n++) begin
        int level = $clog2(n + 2) - 1;
        int ramp = (level < og_ramp) ? level : og_ramp;
        int offset_level = (offset_shift > ramp) ? offset_shift : ramp;
        int gain_level = (gain_shift > ramp) ? gain_shift : ramp;
        if (offset_level >= 4 && gain_level >= 4) return n;
      end
      return -1;
    endfunction

    // Offsets and gains of the first eight channels of every group, which the large build can read
    // between the event of one window and the first write-back of the next
    task read_first_channels(inout int offset[LANES], inout int gain[LANES]);
      bit [31:0] data;
      for (int l = 0; l < LANES; l++)
        if (l % channels() < 8) begin
          rd(BASE_OFFSET + 4 * l, data);
          offset[l] = int'(data);
          rd(BASE_GAIN + 4 * l, data);
          gain[l] = int'(data);
        end
    endtask

    // The working set is read after the write-backs of every window, until each group has run its
    // loops on the second count after its first late run. The run before the first late run takes
    // its own window. A late run takes the window before it only when the loops ran late on that
    // window and also ran on the window before that one. So the first late run takes none and leaves
    // the working set as it is, and when the loops are late from their first run the second run
    // takes none either.
    task check_late_start(string tag);
      int late = first_late_count();
      int groups = LANES / channels();
      int k = channels();
      int previous[2];
      int offset_before[LANES];
      int gain_before[LANES];
      int offset_after[LANES];
      int gain_after[LANES];
      bit seen[2][4];
      bit ran_last[2];  // the loops ran on the window before
      bit late_last[2];  // and ran late
      bit ran_before[2];  // the loops ran on the window before that one
      bit done = 0;
      bit [31:0] data;
      longint last_window;
      real idle = env.apb.idle_chance;
      if (late < 0) return;
      note($sformatf("%s: the loops run late from count %0d on", tag, late));
      rd(ADDR_OG_COUNT, data);
      for (int g = 0; g < 2; g++) previous[g] = int'(data[16*g+:16]);
      read_offsets_gains(offset_before, gain_before);
      offset_after = offset_before;
      gain_after   = gain_before;
      for (int g = 0; g < 2; g++) begin
        seen[g] = '{0, 0, 0, 0};
        ran_last[g] = 0;
        late_last[g] = 0;
        ran_before[g] = 0;
      end
      model_sync();
      last_window = (sb.model.last_decision == null) ? -1 : sb.model.last_decision.last;
      for (int i = 0; i < late + 40 && !done; i++) begin
        tic_window w;
        longint next_write;

        // The reads of the large build end after the next decision, so each window is followed by
        // its last slot rather than by a count of decisions
        wait_window_after(last_window);
        w = sb.model.last_decision;
        last_window = w.last;
        next_write = w.last + (longint'(1) << w.cfg.window_log2) + WRITE_EDGE;
        wait_slot(w.last + EVENT_EDGE + 1);
        env.apb.idle_chance = 0.0;
        rd(ADDR_OG_COUNT, data);
        read_first_channels(offset_after, gain_after);
        env.apb.idle_chance = idle;
        check(last_apb_slot() < next_write, $sformatf(
              "%s: working set read at slot %0d, before the write-backs of the next window (%0d)",
              tag,
              last_apb_slot(),
              next_write
              ));
        done = 1;
        for (int g = 0; g < groups; g++) begin
          int now = int'(data[16*g+:16]);
          bit ran = now == previous[g] + 1;
          bit changed = 0;
          for (int c = 0; c < k; c++)
          if (offset_after[g*k+c] != offset_before[g*k+c] || gain_after[g*k+c] != gain_before[g*k+c])
            changed = 1;
          if (ran && previous[g] >= late - 1 && previous[g] <= late + 2) begin
            int run = previous[g] - late + 1;
            bit takes = previous[g] < late || (late_last[g] && ran_before[g]);
            seen[g][run] = 1;
            if (takes)
              check(changed, $sformatf(
                    "%s group %0d: the run at n = %0d takes a window and moves the working set",
                    tag,
                    g,
                    previous[g]
                    ));
            else
              check(!changed, $sformatf(
                    "%s group %0d: the late run at n = %0d takes no window and writes nothing",
                    tag,
                    g,
                    previous[g]
                    ));
          end
          ran_before[g] = ran_last[g];
          ran_last[g] = ran;
          late_last[g] = ran && previous[g] >= late;
          previous[g] = now;
          if (now <= late + 2) done = 0;
        end
        offset_before = offset_after;
        gain_before   = gain_after;
      end
      for (int g = 0; g < groups; g++)
        check(seen[g][1] && seen[g][2] && seen[g][3] && (late == 0 || seen[g][0]), $sformatf(
              "%s group %0d: runs at n = %0d to %0d each seen alone (%0d%0d%0d%0d)",
              tag,
              g,
              late - 1,
              late + 2,
              seen[g][0],
              seen[g][1],
              seen[g][2],
              seen[g][3]
              ));
    endtask

    task check_against_frontend();
      int offset[LANES];
      int gain[LANES];
      int k = channels();
      read_stable(offset, gain);
      for (int g = 0; g < LANES / k; g++) begin
        real mean_offset = 0.0;
        real inverse_sum = 0.0;
        real common;
        int  worst_o = 0;
        int  worst_g = 0;
        for (int c = 0; c < k; c++) begin
          int p = g * k + c;
          mean_offset += env.fe.offset[p] / real'(k);
          inverse_sum += 1.0 / env.fe.gain[p];
        end
        common = real'(k) / inverse_sum;
        for (int c = 0; c < k; c++) begin
          int l = g * k + c;
          int want_o = int'($floor(16.0 * (env.fe.offset[l] - mean_offset) + 0.5));
          int want_g = int'($floor(262144.0 * (common / env.fe.gain[l] - 1.0) + 0.5));
          int error_o = offset[l] - want_o;
          int error_g = gain[l] - want_g;
          if (error_o < 0) error_o = -error_o;
          if (error_g < 0) error_g = -error_g;
          if (error_o > worst_o) worst_o = error_o;
          if (error_g > worst_g) worst_g = error_g;
          check(error_o <= 12, $sformatf(
                "lane %0d offset %0d, front end asks %0d (within 0.75 LSB)", l, offset[l], want_o));
          check(error_g <= 131, $sformatf(
                "lane %0d gain %0d, front end asks %0d (within 0.05%%)", l, gain[l], want_g));
        end
        note($sformatf(
             "group %0d: worst offset error %0d/16 LSB, worst gain error %0d x 2^-18",
             g,
             worst_o,
             worst_g
             ));
      end
    endtask

    task converge(string tag, output int count[2]);
      real worst_offset[2];
      real worst_image [2];
      int  status;
      int  decided;
      int  loops;
      int  first_count [2];
      model_sync();
      decided = sb.model.decisions;
      loops   = sb.model.loop_runs;
      check_loop_count({tag, " start"}, first_count);
      check_late_start(tag);
      wait_decisions(windows);
      read_working_set_all();
      read_plane_status();
      check(sb.model.loop_runs - loops >= windows * 9 / 10 * (LANES / channels()), $sformatf(
            "%s: loops ran on %0d of %0d windows",
            tag,
            sb.model.loop_runs - loops,
            sb.model.decisions - decided
            ));
      check_loop_count(tag, count);
      for (int g = 0; g < LANES / channels(); g++) begin
        check(count[g] - first_count[g] >= windows * 9 / 10, $sformatf(
              "%s group %0d: OG_COUNT rose from %0d to %0d over %0d windows",
              tag,
              g,
              first_count[g],
              count[g],
              windows
              ));
      end
      check_against_frontend();
      measure_spurs(tag, worst_offset, worst_image, status);
      for (int g = 0; g < LANES / channels(); g++) begin
        check(worst_offset[g] > -400.0 && worst_offset[g] <= -70.0, $sformatf(
              "%s group %0d: offset spurs %0.2f dBc at or below -70 dBc", tag, g, worst_offset[g]));
        check(worst_image[g] > -400.0 && worst_image[g] <= -70.0, $sformatf(
              "%s group %0d: gain spurs %0.2f dBc at or below -70 dBc", tag, g, worst_image[g]));
      end
    endtask

    virtual task body();
      int beta = 12;
      int single[2];
      int dual[2];
      int back[2];
      quiet_mismatch(0.02, 16.0);
      env.fe.noise_rms = tic_frontend::noise_for_snr(1500.0, 60.0);
      tone_inputs(1500.0);
      env.traffic.sync_period = 0;
      hw_reset();
      wr(ADDR_ACQ_SETTLED, 255);
      // A gain loop at GAIN_SHIFT 2 removes c / (n + 1) of the error per window with c below one,
      // so its error falls slower than 1 / n and misses the accuracy checks after 200 windows.
      // Larger shifts hold the loop gain at 2^-SHIFT until n + 1 reaches 2^SHIFT, so they need
      // more windows (+WINDOWS) for the same checks.
      set_og(offset_shift, gain_shift, og_ramp);
      set_est(1, beta);
      note($sformatf(
           "BETA_K %0d, OFFSET_SHIFT %0d, GAIN_SHIFT %0d, OG_RAMP %0d, %0d windows per mode",
           beta,
           offset_shift,
           gain_shift,
           og_ramp,
           windows
           ));
      converge("single", single);
      check_loop_count("single before the switch", single);
      switch_mode_now(1);
      check_loop_count("dual after the switch", dual);
      check(dual[0] == 0 && dual[1] == 0, $sformatf(
            "dual-input mode starts from count zero (%0d, %0d)", dual[0], dual[1]));
      converge("dual", dual);

      // The single-input context keeps its count across the switches
      switch_mode_now(0);
      wait_decisions(2);
      check_loop_count("single again", back);
      check(back[0] >= single[0] && back[0] <= single[0] + 3 && back[1] == 0, $sformatf(
            "single-input count resumes from %0d (%0d), group 1 stays 0 (%0d)",
            single[0],
            back[0],
            back[1]
            ));
      // Runs of more than ACQ_SETTLED (255) windows go on into acquisition
      if (back[0] < 255 && dual[0] < 255)
        check(sb.model.seq[0][0].state == SEQ_SETTLE && sb.model.seq[1][0].state == SEQ_SETTLE,
              "no acquisition started");
    endtask
  endclass

  // 15. QUALIFICATION CASES
  class tic_test_qual_cases extends tic_cal_test;
    localparam real CommonOffset = 5.0;  // LSB
    localparam int Kinds = 10;
    tic_tap_probe probe;
    int cases_checked[Kinds];

    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("qual_cases", vif, seed);
      watchdog_cycles = 400000;
      foreach (cases_checked[kind]) cases_checked[kind] = 0;
    endfunction

    // Set the input of a group: 0 tone, 1 tone at fs/K, 2 tone at an odd multiple of fs/(2K),
    // 3 tone near fs/2, 4 silence, 5 white noise, 6 and 7 tones inside and outside the band that
    // the variance-spread check refuses around an odd multiple of fs/(2K), 8 silence with the
    // group's offsets cleared, 9 the same with a common converter offset
    task set_input(int g, int kind);
      int k = channels();
      real common = (kind == 9) ? CommonOffset * ((rng.range(0, 1) == 0) ? -1.0 : 1.0) : 0.0;
      env.fe.set_silence(g);
      for (int c = 0; c < k; c++) env.fe.offset[env.fe.lane_map[g*k+c]] = common;
      case (kind)
        6, 7: env.fe.add_tone(g, 1500.0, real'((k == 4) ? 1 : 3) / real'(2 * k) + spread_offset(kind), 0.3927);
        0: env.fe.add_tone(g, 1500.0, 0.0731 + 0.04 * real'(g), 0.4);
        1: env.fe.add_tone(g, 1500.0, 1.0 / real'(k), 0.3);
        2: begin
          int multiple = (k == 4) ? 1 : 2 * rng.range(0, 1) + 1;
          env.fe.add_tone(g, 1500.0, real'(multiple) / real'(2 * k), 0.3927);
        end
        3: env.fe.add_tone(g, 1500.0, 0.49, 0.7);
        4, 8, 9: ;
        default: env.fe.set_white(g, 300.0);
      endcase
    endtask

    // A tone at channel-rate offset delta from 1/2 spreads the channel variances by
    // sin(2 pi delta W) / (W sin(2 pi delta)), which reaches QUAL_SPREAD (0.25) at 2 delta W = 0.788.
    // The inside tone sits at half that offset and the outside one at 1.6 times it, where the
    // spread is 0.18.
    function real spread_offset(int kind);
      real bound = 0.394 / (real'(channels()) * real'(1 << sb.model.regs.window_log2));
      return (kind == 6) ? 0.5 * bound : 1.6 * bound;
    endfunction

    function string case_name(int kind);
      case (kind)
        6: return "tone inside the variance-spread band";
        7: return "tone outside the variance-spread band";
        0: return "tone at 0.07 fs";
        1: return "tone at fs/K";
        2: return "tone at an odd multiple of fs/2K";
        3: return "tone at 0.49 fs";
        4: return "silence";
        8: return "silence, offsets cleared";
        9: return "silence with a common offset";
        default: return "white noise";
      endcase
    endfunction

    // Bits that must fail for an input kind, and bits that must pass. Plain silence keeps the
    // offsets that the loops left on the tone, a pattern with zero group mean, so its output power
    // can pass the floor, and then the pattern fails the variance ratio. It must fail, but which
    // checks fail follows from the stream alone. A common offset stays in the output, because the
    // loops hold the group mean of the offsets at zero, and it passes the power floor.
    function bit [6:0] must_fail(int kind);
      case (kind)
        6: return 7'b1000000;
        7: return 7'b0000000;
        1: return 7'b0100000;
        2: return 7'b1000000;
        3: return 7'b0000110;
        8: return 7'b0001100;
        5, 9: return 7'b0000100;
        default: return 7'b0000000;
      endcase
    endfunction

    // A tone at fs/K is at fs/4 when K = 4, on the default upper bandwidth bound
    function bit [6:0] must_pass(int kind);
      case (kind)
        0, 7: return 7'b1111111;
        6: return 7'b0111111;
        1: return (channels() == 4) ? 7'b0011101 : 7'b0011111;
        2: return 7'b0111111;
        9: return 7'b0111011;
        default: return 7'b0010000;
      endcase
    endfunction

    function bit must_refuse(int kind);
      return kind != 0 && kind != 7;
    endfunction

    // Offsets of the silent groups of kinds 8 and 9 staged as zero, the others as they stand, and
    // applied while frozen
    task clear_offsets(int kinds[2]);
      bit [31:0] data;
      bit any = 0;
      int groups = LANES / channels();
      for (int g = 0; g < groups; g++) if (kinds[g] == 8 || kinds[g] == 9) any = 1;
      if (!any) return;
      for (int l = 0; l < LANES; l++) begin
        int kind = kinds[l/channels()];
        rd(BASE_OFFSET + 4 * l, data);
        wr(BASE_OFFSET_STAGE + 4 * l, (kind == 8 || kind == 9) ? 32'h0 : data);
      end
      apply_now(3'b001);
      for (int l = 0; l < LANES; l++) begin
        int kind = kinds[l/channels()];
        if (kind == 8 || kind == 9) rd_expect(BASE_OFFSET + 4 * l, 32'h0);
      end
    endtask

    // SD and K G' of the variance-spread check, on the channel variances of a group scaled by t
    function void spread_terms(longint variance[LANES], int k, int w, longint sp, longint group_var,
                               output wide_t sd, output wide_t scaled_group);
      int shift = bitlen(sp) - w - 16;
      wide_t total = 0;
      wide_t squares = 0;
      if (shift < 0) shift = 0;
      for (int c = 0; c < k; c++) begin
        wide_t scaled = wide_t'(variance[c]) >>> shift;
        total += scaled;
        squares += scaled * scaled;
      end
      sd = wide_t'(k) * squares - total * total;
      scaled_group = wide_t'(k) * (wide_t'(group_var) >>> shift);
    endfunction

    // Variance-spread check of the qualification table, with the pattern amplitude that the check
    // compares with QUAL_SPREAD 2^-16
    function bit spread_passes(longint variance[LANES], int k, int w, longint sp, longint group_var,
                               longint bound, output real amplitude);
      wide_t sd;
      wide_t scaled_group;
      wide_t limit;
      spread_terms(variance, k, w, sp, group_var, sd, scaled_group);
      limit = wide_t'(bound) * scaled_group;
      amplitude = (scaled_group == 0) ? 0.0 : $sqrt(2.0 * real'(sd)) / real'(scaled_group);
      return sd * (wide_t'(1) <<< 33) <= limit * limit;
    endfunction

    // Fail reasons of group g from the recorded stream of window first..last, by the checks of the
    // qualification table. The wrap pairs of the first slot use the slot before the window.
    function bit [6:0] stream_reasons(int g, longint first, longint last, cal_regs_t cfg,
                                      output bit complete, output string stats);
      int k = channels();
      int kappa = $clog2(k);
      int lo = g * k;
      int w = cfg.window_log2;
      longint window = longint'(1) << w;
      longint sc1 = 0;
      longint sc2 = 0;
      longint sp = 0;
      longint clips = 0;
      longint s1[LANES];
      longint s2[LANES];
      longint variance[LANES];
      longint sum_s1 = 0;
      longint sv = 0;
      longint group_var;
      real amplitude;
      bit [6:0] reasons = '0;
      stats = "";
      complete = 1;
      for (longint n = first - 1; n <= last; n++)
      if (!probe.data.exists(n)) begin
        stats = $sformatf("slot %0d not recorded", n);
        complete = 0;
        return '0;
      end
      for (int c = 0; c < k; c++) begin
        s1[c] = 0;
        s2[c] = 0;
      end
      for (longint n = first; n <= last; n++) begin
        if (((probe.clip[n] >> lo) & ((LANES'(1) << k) - LANES'(1))) != 0) clips++;
        for (int c = 0; c < k; c++) begin
          longint z = longint'(probe.z(n, lo + c));
          s1[c] += z;
          s2[c] += z * z;
          for (int lag = 1; lag <= 2; lag++) begin
            longint other = (c >= lag) ? longint'(probe.z(n, lo + c - lag)) :
                longint'(probe.z(n - 1, lo + c - lag + k));
            if (lag == 1) sc1 += (z - other) * (z - other);
            else sc2 += (z - other) * (z - other);
          end
        end
      end
      for (int c = 0; c < k; c++) begin
        variance[c] = (window * s2[c] - s1[c] * s1[c]) >>> (2 * w);
        sv += variance[c];
        sum_s1 += s1[c];
        sp += s2[c];
      end
      group_var = (longint'(k) * window * sp - sum_s1 * sum_s1) >>> (2 * w + 2 * kappa);
      reasons[0] = !(sc1 * 16384 >= sp * cfg.bw_lo);
      reasons[1] = !(sc1 * 16384 <= sp * cfg.bw_hi);
      reasons[2] = !(sc2 * 4096 > sc1 * cfg.lag);
      reasons[3] = !(sp >= cfg.power * (longint'(1) << (w + kappa)));
      reasons[4] = !(clips < cfg.clip);
      reasons[5] = !(sv * 65536 > cfg.var_min * longint'(k) * group_var);
      reasons[6] = !spread_passes(variance, k, w, sp, group_var, cfg.spread, amplitude);
      stats = $sformatf(
          "SC2/SC1 %.3f, power per sample %.1f, group mean %.1f, SV/(K G) %.3f, spread %.3f",
          (sc1 == 0) ? 0.0 : real'(sc2) / real'(sc1),
          real'(sp) / real'(window * k),
          real'(sum_s1) / real'(window * k),
          (group_var == 0) ? 0.0 : real'(sv) / (real'(k) * real'(group_var)),
          amplitude
      );
      return reasons;
    endfunction

    // Apply input kinds to the groups, wait for two clean windows and check the decision. The
    // loops are frozen over the window in which the input changes, so that they never take in a
    // mix of two inputs.
    task run_case(int kind0, int kind1);
      bit [31:0] status;
      bit [31:0] irq_before;
      bit [31:0] data;
      int offset_before[LANES];
      int gain_before[LANES];
      tic_window decided;
      int offset_after[LANES];
      int gain_after[LANES];
      longint changed;
      int groups = LANES / channels();
      int kinds[2];
      kinds[0] = kind0;
      kinds[1] = kind1;
      freeze(1);
      clear_offsets(kinds);
      for (int g = 0; g < groups; g++) set_input(g, kinds[g]);
      changed = slot_now() + 2;
      probe.arm(sb.model.slot0_edge, changed - 2,
                changed + 6 * (longint'(1) << sb.model.regs.window_log2));
      model_sync();
      while (sb.model.window == null || sb.model.window.first <= changed) begin
        wait_slots(8);
        model_sync();
      end
      wait_slot(sb.model.window.first + DECIDE_EDGE + 2);
      freeze(0);
      wait_window_after(changed);
      rd(ADDR_IRQ_STATUS, irq_before);
      read_offsets_gains(offset_before, gain_before);
      wait_window_after(sb.model.last_decision.last);
      rd(ADDR_QUAL_STATUS, status);
      decided = sb.model.last_decision;
      rd(ADDR_IRQ_STATUS, data);
      read_offsets_gains(offset_after, gain_after);
      check(decided.first > changed && slot_now() < decided.last + DECIDE_EDGE + 256 &&
                decided.cfg.window_log2 <= 10, $sformatf(
            "QUAL_STATUS read after the decision of window %0d..%0d and before the next one",
            decided.first,
            decided.last
            ));
      for (int g = 0; g < groups; g++) begin
        bit [6:0] reasons = status[8*g+:7];
        bit passed = status[8*g+7];
        int first = g * channels();
        bit moved = 0;
        string stats;
        bit complete;
        bit [6:0] expected = stream_reasons(
            g, decided.first, decided.last, decided.cfg, complete, stats
        );
        note($sformatf(
             "group %0d, %s: QUAL_STATUS reasons %b, qualified %0d, %s",
             g,
             case_name(
                 kinds[g]
             ),
             reasons,
             passed,
             stats
             ));
        check(complete && reasons == expected, $sformatf(
              "group %0d %s: reasons %b, the checks on the output stream give %b",
              g,
              case_name(
                  kinds[g]
              ),
              reasons,
              expected
              ));
        if (must_refuse(kinds[g]))
          check(!passed, $sformatf("group %0d %s fails qualification", g, case_name(kinds[g])));
        cases_checked[kinds[g]]++;
        check((reasons & must_fail(kinds[g])) == must_fail(kinds[g]), $sformatf(
              "group %0d %s fails checks %b (reasons %b)",
              g,
              case_name(
                  kinds[g]
              ),
              must_fail(
                  kinds[g]
              ),
              reasons
              ));
        check((reasons & must_pass(kinds[g])) == 0, $sformatf(
              "group %0d %s passes checks %b (reasons %b)",
              g,
              case_name(
                  kinds[g]
              ),
              must_pass(
                  kinds[g]
              ),
              reasons
              ));
        check(passed == (reasons == 0), "qualified bit is the absence of fail reasons");
        for (int c = 0; c < channels(); c++)
        if (offset_before[first+c] != offset_after[first+c] ||
            gain_before[first+c] != gain_after[first+c])
          moved = 1;
        if (must_refuse(kinds[g]))
          check(!moved, $sformatf(
                "group %0d %s: no offset or gain moves on a failed window", g, case_name(kinds[g])
                ));
      end
      read_plane_status();
    endtask

    // Clipping bursts: isolated clips keep slots n - 1 to n + 1 out of the estimators, and a
    // window fails once it holds QUAL_CLIP clipped slots
    task clip_case(int bursts);
      bit [31:0] status;
      tic_window w;
      longint first;
      longint expected[2];
      int groups = LANES / channels();
      for (int g = 0; g < groups; g++) set_input(g, 0);
      wait_window_after(slot_now());
      model_sync();
      first = sb.model.window.last + 1;
      probe.arm(sb.model.slot0_edge, first - 2, first + 258);
      for (int i = 0; i < bursts; i++) begin
        int spacing = 200 / bursts;
        int jitter = rng.range(0, 10);
        int length = 1 + rng.range(0, 1);
        env.fe.add_burst(slot_edge(first + 40 + longint'(i) * longint'(spacing) + longint'(jitter)),
                         longint'(length), 2.5);
      end
      wait_window_after(first - 1);
      w = sb.model.last_decision;
      check(w.first == first, $sformatf("window of slot %0d decided", first));
      rd(ADDR_QUAL_STATUS, status);
      for (int g = 0; g < groups; g++) begin
        int lo = g * channels();
        int hi = lo + channels() - 1;
        longint clipped = 0;
        expected[g] = 0;
        for (longint n = first; n <= w.last; n++) begin
          if (probe.eligible(n, lo, hi)) expected[g]++;
          if (((probe.clip[n] >> lo) & ((LANES'(1) << channels()) - LANES'(1))) != 0) clipped++;
        end
        note($sformatf(
             "%0d bursts, group %0d: %0d clipped slots, %0d eligible slots",
             bursts,
             g,
             clipped,
             expected[g]
             ));
        check(w.eligible[g] == expected[g], $sformatf(
              "group %0d: model counts %0d eligible slots, the stream gives %0d",
              g,
              w.eligible[g],
              expected[g]
              ));
        check(status[8*g+4] == (clipped >= 4), $sformatf(
              "group %0d: clip check %0d with %0d clipped slots and QUAL_CLIP 4",
              g,
              status[8*g+4],
              clipped
              ));
      end
      for (int g = 0; g < groups; g++) begin
        string stats;
        bit complete;
        bit [6:0] want = stream_reasons(g, first, w.last, w.cfg, complete, stats);
        check(complete && status[8*g+:7] == want, $sformatf(
              "group %0d with %0d bursts: reasons %b, the checks on the output stream give %b (%s)",
              g,
              bursts,
              status[8*g+:7],
              want,
              stats
              ));
      end
      wait_slots(2);
      snapshot_peek();
    endtask

    task snapshot_peek();
      longint value[6][LANES];
      snapshot_all(value);
    endtask

    task cases();
      for (int kind = 1; kind <= 9; kind++) begin
        run_case(kind, 0);
        if (channels() < LANES) run_case(0, kind);
        run_case(0, 0);
      end
      wr(ADDR_QUAL_CLIP, 4);
      clip_case(1);
      clip_case(3);
      clip_case(6);
      wr(ADDR_QUAL_CLIP, 16);
    endtask

    virtual task body();
      bit [31:0] data;
      probe = new();
      env.mon.add_listener(probe);
      quiet_mismatch(0.01, 0.0);
      env.fe.noise_rms = 1.0;
      env.traffic.sync_period = 0;
      hw_reset();
      wr(ADDR_ACQ_SETTLED, 255);
      // A slow mean estimate keeps the tone's ripple out of the offsets, so silence is silence, and
      // fast loops settle the offsets before the first case
      set_est(1, 12);
      set_og(1, 2);
      run_case(0, 0);
      cases();
      rd(ADDR_IRQ_STATUS, data);
      check(data[IRQ_BIT_QUAL_LOSS0], "QUAL_LOSS0 set by a failed window after a qualified one");
      wr(ADDR_IRQ_STATUS, 32'hFF);
      switch_mode_now(1);
      run_case(0, 0);
      cases();
      rd(ADDR_IRQ_STATUS, data);
      check(data[IRQ_BIT_QUAL_LOSS0] && data[IRQ_BIT_QUAL_LOSS0+1],
            "QUAL_LOSS0 and QUAL_LOSS1 set in dual-input mode");
      for (int kind = 0; kind < Kinds; kind++)
      check(cases_checked[kind] > 0, $sformatf(
            "%s checked on %0d decisions", case_name(kind), cases_checked[kind]));
    endtask
  endclass

  // 16. PARAMETER CHANGES UNDER TRAFFIC
  class tic_test_param_changes extends tic_cal_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("param_changes", vif, seed);
      watchdog_cycles = 600000;
    endfunction

    task frozen_still();
      int offset_a[LANES];
      int gain_a[LANES];
      int offset_b[LANES];
      int gain_b[LANES];
      bit same = 1;
      freeze(1);
      wait_decisions(1);
      read_offsets_gains(offset_a, gain_a);
      wait_decisions(3);
      read_offsets_gains(offset_b, gain_b);
      foreach (offset_a[l]) if (offset_a[l] != offset_b[l] || gain_a[l] != gain_b[l]) same = 0;
      check(same, "no offset or gain moves while frozen");
      check(sb.model.write_backs.size() == 0, "no write-back scheduled while frozen");
      freeze(0);
    endtask

    task random_change();
      case (rng.range(
          0, 7
      ))
        0:
        set_est(1, rng.range(4, 20), rng.range(4, 10), 1'(rng.range(0, 1)), rng.range(0, LANES - 1
                ));
        1: wr(ADDR_EST_WINDOW, 32'(rng.range(8, 9)));
        2: set_og(rng.range(1, 4), rng.range(1, 4), rng.range(0, 10));
        3: wr(ADDR_TRACK_GAIN, {19'b0, 5'(rng.range(8, 14)), 3'b0, 5'(rng.range(2, 6))});
        4: wr(ADDR_QUAL_BW_LO, 32'(rng.range(0, 400)));
        5: begin
          freeze(1);
          wait_slots(rng.range(0, 600));
          freeze(0);
        end
        6: wr(ADDR_EST_SIGMA2, 32'(rng.range(0, 200)));
        default: wr(ADDR_LEARN_PERIOD, 32'(rng.range(1, 20)));
      endcase
      wait_slots(rng.range(20, 500));
      if (rng.chance(0.3)) read_plane_status();
      if (rng.chance(0.2)) read_working_set(2);
    endtask

    virtual task body();
      env.fe.randomize_mismatch(0.01, 0.015, 8.0, 0.1);
      env.fe.noise_rms = 1.0;
      tone_inputs(1400.0);
      env.traffic.sync_period = 0;
      hw_reset();
      wr(ADDR_ACQ_SETTLED, 4);
      wr(ADDR_ACQ_PASSES, 2);
      set_est(1, 8, 8);
      wait_decisions(6);
      for (int i = 0; i < 60; i++) random_change();
      frozen_still();
      switch_mode_now(1);
      for (int i = 0; i < 60; i++) random_change();
      frozen_still();
      wait_decisions(2);
      read_working_set_all();
      read_plane_status();
      check(sb.model.loop_runs > 40, $sformatf("loops ran on %0d windows", sb.model.loop_runs));
    endtask
  endclass

  // 17. MODE SWITCH INTO A CONVERGED MODE
  // The first window of the new mode fails on silence and the next passes. The committed state
  // after the first window is empty, and after the second it holds exactly the recursion over the
  // second window's eligible slots, so no statistic of the old mode reaches a loop. The window is
  // long enough for the snapshot of the first window to be read before the second is decided.
  class tic_test_switch_converged extends tic_cal_test;
    tic_tap_probe probe;
    longint window_size;

    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("switch_converged", vif, seed);
      watchdog_cycles = 600000;
      window_size = (LANES == 32) ? 1024 : 256;
    endfunction

    task snap_value(int q, int l, output longint value);
      bit [31:0] word[3];
      for (int w = 0; w < 3; w++) rd(BASE_SNAP + 'h200 * q + 16 * l + 4 * w, word[w]);
      value = (longint'(word[2]) << 32) | (longint'(word[1]) << 16) | longint'(word[0]);
      if (q == 4 && word[2][31]) value = value | (64'hFFFF << 48);
    endtask

    task switch_case(int target, int beta);
      longint f;
      bit [31:0] data;
      bit empty = 1;
      int k = (target != 0) ? LANES / 2 : LANES;
      int groups = LANES / k;
      wait_slots(rng.range(0, 200));
      sync_in(24, f);
      env.fe.schedule_mode(slot_edge(f), 1'(target), identity_map());
      env.fe.add_burst(slot_edge(f - 2), window_size + 2, 0.0);
      probe.arm(sb.model.slot0_edge, f + window_size - 1, f + 2 * window_size);
      wr(ADDR_MODE, {30'b0, 1'b1, 1'(target)});
      wait_switch_taken(100);
      check(sb.model.commits[$].slot == f, $sformatf("switch taken on sync slot %0d", f));

      // first window: fails, nothing committed
      wait_window_after(f - 1);
      wr(ADDR_SNAPSHOT, 1);
      check(sb.model.last_decision.first == f && slot_now() < f + window_size + DECIDE_EDGE + 40,
            "snapshot taken after the first window of the new mode is decided");
      rd(ADDR_QUAL_STATUS, data);
      for (int g = 0; g < groups; g++)
        check(!data[8*g+7], $sformatf(
              "group %0d: first window after the switch fails (%08h)", g, data));
      rd(ADDR_EST_STATUS, data);
      check(data[13:12] == 0, $sformatf(
            "committed state invalid after the first window (%08h)", data));
      for (int l = 0; l < LANES; l++) begin
        longint value;
        bit [31:0] word;
        snap_value(3, l, value);
        if (value != 0) empty = 0;
        snap_value(4, l, value);
        if (value != 0) empty = 0;
        rd(BASE_SNAP + 16 * l, word);
        if (word != 0) empty = 0;
      end
      check(empty, "snapshot after the failed first window holds no statistic");

      // second window: qualifies, and its statistics alone are committed
      wait_window_after(f);
      wr(ADDR_SNAPSHOT, 1);
      check(slot_now() < f + 2 * window_size + DECIDE_EDGE + 40,
            "snapshot taken after the second window is decided");
      for (int g = 0; g < groups; g++)
        check(sb.model.last_decision.loops_ran[g], $sformatf(
              "group %0d: loops run on the second window", g));
      rd(ADDR_QUAL_STATUS, data);
      for (int g = 0; g < groups; g++)
        check(data[8*g+7], $sformatf("group %0d: second window qualifies (%08h)", g, data));
      check_second_window(f + window_size, k, beta);
    endtask

    // P and A of every lane from the recursion over the second window's eligible slots alone
    task check_second_window(longint first, int k, int beta);
      int groups = LANES / k;
      for (int g = 0; g < groups; g++) begin
        longint p[LANES];
        longint a[LANES];
        int count = 0;
        for (int l = 0; l < LANES; l++) begin
          p[l] = 0;
          a[l] = 0;
        end
        for (longint n = first; n < first + window_size; n++) begin
          if (!probe.eligible(n, g * k, g * k + k - 1)) continue;
          count++;
          for (int l = g * k; l < g * k + k; l++) begin
            longint zv = longint'(probe.z(n, l));
            p[l] = p[l] - (p[l] >> beta) + ((zv * zv) << (16 - beta));
            a[l] = a[l] - (a[l] >>> beta) + (zv <<< (16 - beta));
          end
        end
        for (int l = g * k; l < g * k + k; l++) begin
          longint seen_p;
          longint seen_a;
          snap_value(3, l, seen_p);
          snap_value(4, l, seen_a);
          check(seen_p == p[l] && seen_a == a[l], $sformatf(
                "lane %0d: snapshot P %0d A %0d, recursion over %0d slots of the window gives %0d %0d",
                l,
                seen_p,
                seen_a,
                count,
                p[l],
                a[l]
                ));
        end
      end
    endtask

    virtual task body();
      int beta = rng.range(6, 9);
      probe = new();
      env.mon.add_listener(probe);
      quiet_mismatch(0.015, 6.0);
      env.fe.noise_rms = 1.0;
      tone_inputs(1500.0);
      env.traffic.sync_period = 0;
      hw_reset();
      wr(ADDR_ACQ_SETTLED, 255);
      wr(ADDR_EST_WINDOW, $clog2(window_size));
      set_est(1, beta);
      wait_decisions(20);
      switch_case(1, beta);
      wait_decisions(20);
      switch_case(0, beta);
      wait_decisions(4);
      switch_case(1, beta);
      read_plane_status();
    endtask
  endclass

  // 18. ACCUMULATOR RANGE
  // Recursive mode with k = 20 and a full-scale tone at 0.24 fs. The model computes C and P in
  // full precision and flags any value past 48 bits, and the snapshots are compared word for word.
  class tic_test_msd_overflow extends tic_cal_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("msd_overflow", vif, seed);
      watchdog_cycles = 600000;
    endfunction

    virtual task body();
      longint value[6][LANES];
      longint slots = 420000;
      longint eligible;
      real lag_power[3];
      real mean_u[3];
      tic_tap_probe probe = new();
      env.fe.randomize_mismatch(0.0, 0.0, 0.0, 0.0);
      env.fe.noise_rms = 0.0;
      env.fe.set_silence(1);
      env.fe.add_tone(0, 2046.0, 0.24, 0.1);
      env.traffic.sync_period = 0;
      env.mon.add_listener(probe);
      hw_reset();
      set_est(0, 20, 13, 1);
      for (int i = 0; i < 3; i++) lag_power[i] = 0.0;
      for (int i = 1; i <= 4; i++) begin
        wait_slot(slots * longint'(i) / 4);
        snapshot_all(value);
        note($sformatf(
             "slot %0d: C_1 %0d, C_2 %0d, C_3 %0d, P %0d on lane 0",
             slot_now(),
             value[0][0],
             value[1][0],
             value[2][0],
             value[3][0]
             ));
      end
      model_sync();
      note($sformatf(
           "largest accumulator value %0d (2^%0.2f)",
           sb.model.acc_peak,
           $ln(
               real'(sb.model.acc_peak)
           ) / $ln(
               2.0
           )
           ));
      check(sb.model.acc_peak < (64'sd1 <<< 48), "every C and P within 48 bits");
      check(sb.model.model_errors.size() == 0, "no accumulator flagged by the model");

      // C settles at 2^16 E[u]: the eligible slots so far give the expected fraction
      probe.arm(sb.model.slot0_edge, slot_now(), slot_now() + 2047);
      wait_slots(2100);
      for (int lag = 1; lag <= 3; lag++) begin
        real sum = 0.0;
        int  count = 0;
        for (longint n = probe.first + 1; n <= probe.last; n++) begin
          for (int c = 0; c < LANES; c++) begin
            real d;
            if (c >= lag) d = real'(probe.z(n, c) - probe.z(n, c - lag));
            else d = real'(probe.z(n, c) - probe.z(n - 1, c - lag + LANES));
            sum += d * d;
            count++;
          end
        end
        mean_u[lag-1] = sum / real'(count);
      end
      while (slot_now() % 256 < 100 || slot_now() % 256 > 180) wait_slots(1);
      eligible = (slot_now() / 256) * 256;
      snapshot_all(value);
      for (int lag = 0; lag < 3; lag++) begin
        real want = 65536.0 * mean_u[lag] * (1.0 - $exp(-real'(eligible) / 1048576.0));
        real seen = real'(value[lag][0]);
        note($sformatf(
             "C_%0d of lane 0: %0.4e, 2^16 E[u] times the settled fraction %0.4e",
             lag + 1,
             seen,
             want
             ));
        check(seen > 0.97 * want && seen < 1.03 * want, $sformatf(
              "C_%0d follows the recursion toward 2^16 E[u]", lag + 1));
      end
    endtask
  endclass

  // 19. LONG LOOP RUN WITH AGGRESSIVE GAINS
  class tic_test_og_drift extends tic_cal_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("og_drift", vif, seed);
      watchdog_cycles = 900000;
    endfunction

    task watch_means(string tag, int rounds);
      int worst_o = 0;
      int worst_g = 0;
      for (int i = 0; i < rounds; i++) begin
        int offset[LANES];
        int gain[LANES];
        int k = channels();
        wait_decisions(20);
        read_stable(offset, gain);
        for (int g = 0; g < LANES / k; g++) begin
          int sum_o = 0;
          int sum_g = 0;
          for (int c = 0; c < k; c++) begin
            sum_o += offset[g*k+c];
            sum_g += gain[g*k+c];
          end
          check(sum_o <= k && sum_o >= -k, $sformatf(
                "%s group %0d: mean offset %0d/%0d within one LSB of zero", tag, g, sum_o, k));
          check(sum_g <= k && sum_g >= -k, $sformatf(
                "%s group %0d: mean gain %0d/%0d within one LSB of zero", tag, g, sum_g, k));
          if ((sum_o < 0 ? -sum_o : sum_o) > worst_o) worst_o = (sum_o < 0) ? -sum_o : sum_o;
          if ((sum_g < 0 ? -sum_g : sum_g) > worst_g) worst_g = (sum_g < 0) ? -sum_g : sum_g;
        end
      end
      note($sformatf("%s: largest group sum of offsets %0d, of gains %0d", tag, worst_o, worst_g));
    endtask

    virtual task body();
      quiet_mismatch(0.02, 16.0);
      env.fe.noise_rms = 1.0;
      tone_inputs(1500.0);
      env.traffic.sync_period = 0;
      hw_reset();
      wr(ADDR_ACQ_SETTLED, 255);
      // The fastest loops allowed, without the ramp
      set_og(1, 1, 0);
      set_est(1, 8);
      watch_means("single", 12);
      switch_mode_now(1);
      watch_means("dual", 12);
      read_plane_status();
    endtask
  endclass

  // 20. SNAPSHOT COHERENCE
  class tic_test_snapshot extends tic_cal_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("snapshot_coherence", vif, seed);
      watchdog_cycles = 400000;
    endfunction

    // A snapshot written at an edge around a decision edge E + 48
    task snapshot_at_decision(int lag);
      longint e;
      longint again[6][LANES];
      bit [31:0] data;
      bit [31:0] est;
      model_sync();
      e = sb.model.window.last + DECIDE_EDGE + longint'(lag);
      if (slot_edge(e) - edge_now() < 8) e += longint'(1) << sb.model.window.cfg.window_log2;
      rd(ADDR_EST_STATUS, est);
      wr_at(ADDR_SNAPSHOT, 1, slot_edge(e));
      rd(ADDR_SNAPSHOT, data);
      check(data[0] == 0, "SNAPSHOT bit 0 reads 0");
      for (int q = 0; q < 6; q++)
        for (int l = 0; l < LANES; l++)
          for (int w = 0; w < 3; w++) peek(BASE_SNAP + 'h200 * q + 16 * l + 4 * w);
      wait_decisions(1);
      for (int q = 0; q < 6; q++)
        for (int l = 0; l < LANES; l++) begin
          bit [31:0] word;
          rd(BASE_SNAP + 'h200 * q + 16 * l + 4 * (l % 3), word);
        end
      snapshot_all(again);
      rd(ADDR_EST_STATUS, est);
      rd(ADDR_SNAPSHOT, data);
      check(data[2:1] == est[13:12], $sformatf(
            "snapshot valid bits %b equal EST_STATUS committed-valid %b", data[2:1], est[13:12]));
    endtask

    virtual task body();
      longint value[6][LANES];
      longint later[6][LANES];
      bit same;
      env.fe.randomize_mismatch(0.0, 0.02, 16.0, 0.0);
      env.fe.noise_rms = 1.0;
      tone_inputs(1500.0);
      env.traffic.sync_period = 0;
      hw_reset();
      wr(ADDR_ACQ_SETTLED, 255);
      set_est(1, rng.range(6, 12));
      wait_decisions(4);
      for (int i = 0; i < 4; i++) snapshot_at_decision(rng.range(-2, 2));
      snapshot_all(value);
      wait_decisions(2);
      same = 1;
      for (int q = 0; q < 6; q++)
        for (int l = 0; l < LANES; l++) begin
          bit [31:0] word;
          rd(BASE_SNAP + 'h200 * q + 16 * l, word);
          if (word != 32'(value[q][l] & 64'hFFFF)) same = 0;
        end
      check(same, "snapshot words stay as taken while the estimators run on");
      snapshot_all(later);
      same = 1;
      for (int l = 0; l < LANES; l++) if (later[3][l] != value[3][l]) same = 0;
      check(!same, "a new snapshot holds the newer committed state");
      switch_mode_now(1);
      wait_slots(int'(ESTIMATOR_EDGE) + 16);
      snapshot_all(value);
      same = 1;
      for (int q = 0; q < 5; q++) for (int l = 0; l < LANES; l++) if (value[q][l] != 0) same = 0;
      check(same, "snapshot right after a mode switch holds the cleared state");
      wait_decisions(3);
      for (int i = 0; i < 4; i++) snapshot_at_decision(rng.range(-2, 2));
    endtask
  endclass

  // 21. REQUESTS WHILE A WINDOW'S RESULTS ARE IN FLIGHT
  // A software load, a mode switch and a calibration reset placed between the read point of a
  // window and its last write-back or its event, checked frame by frame against the model.
  class tic_test_inflight extends tic_cal_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("inflight", vif, seed);
      watchdog_cycles = 900000;
    endfunction

    // Last slot of the window now being collected, far enough ahead for a write at E + 48
    function longint window_ahead();
      longint last = sb.model.window.last;
      if (slot_edge(last + DECIDE_EDGE) - edge_now() < 12)
        last += longint'(1) << sb.model.window.cfg.window_log2;
      return last;
    endfunction

    // An offset load that lands while the window's offset write-backs are in flight
    task load_in_flight();
      longint base;
      longint e;
      int lane = rng.range(0, LANES - 1);
      int value = rng.range(-300, 300);
      bit [31:0] data;
      wr(BASE_OFFSET_STAGE + 4 * lane, 32'(value));
      model_sync();
      base = window_ahead();
      e = slot_edge(base + DECIDE_EDGE + longint'(rng.range(4, 100)));
      wr_at(ADDR_APPLY, 32'h001, e);
      wait_apply_taken(400);
      note($sformatf(
           "offset load written at E + %0d, taken on slot E + %0d",
           e - slot_edge(
               base
           ),
           sb.model.commits[$].slot - base
           ));
      if (slot_now() < base + EVENT_EDGE + 4) wait_slot(base + EVENT_EDGE + 4);
      rd(BASE_OFFSET + 4 * lane, data);
      check(int'(data) == value, $sformatf(
            "OFFSET[%0d] holds the load %0d after the window's write-backs (%0d)",
            lane,
            value,
            int'(data)
            ));
      read_working_set_all();
    endtask

    // A mode switch or a calibration reset between the read point and the event of a window
    task cut_in_flight(bit cal_reset, int where);
      longint base;
      longint e;
      longint taken;
      bit [31:0] data;
      int outgoing = sb.model.mode;
      model_sync();
      base = window_ahead();
      case (where)
        0: e = slot_edge(base + DECIDE_EDGE + longint'(rng.range(4, 100)));
        1: e = slot_edge(base + WRITE_EDGE + longint'(rng.range(0, 3 * LANES - 1)));
        default: e = slot_edge(base + EVENT_EDGE - longint'(rng.range(1, 3)));
      endcase
      wr(ADDR_ERR, 32'h3F);
      flags.clear();
      if (cal_reset) begin
        wr_at(ADDR_CTRL, 32'h2, e);
        wait_slot(base + EVENT_EDGE + 4);
        model_sync();
        taken = sb.model.strobe_slots[$];
        note($sformatf(
             "calibration reset written at E + %0d, taken on slot E + %0d",
             e - slot_edge(
                 base
             ),
             taken - base
             ));
        for (int l = 0; l < LANES; l++) begin
          rd(BASE_OFFSET + 4 * l, data);
          check(data == 0, $sformatf(
                "OFFSET[%0d] %0d stays cleared after the calibration reset", l, int'(data)));
          rd(BASE_SKEW + 4 * l, data);
          check(data == 0, $sformatf(
                "SKEW[%0d] %0d stays cleared after the calibration reset", l, int'(data)));
        end
      end else begin
        wr_at(ADDR_MODE, {30'b0, 1'b0, 1'(1 - outgoing)}, e);
        wait_switch_taken(600);
        taken = sb.model.commits[$].slot;
        env.fe.set_mode(1'(sb.model.mode), identity_map());
        note($sformatf(
             "mode switch written at E + %0d, taken on slot E + %0d",
             e - slot_edge(
                 base
             ),
             taken - base
             ));
        wait_slot(base + EVENT_EDGE + 60);
        if (taken < base + EVENT_EDGE) begin
          int strobes = 0;
          foreach (flags.strobe_edges[i])
          if (flags.strobe_edges[i] > slot_edge(taken + 1)) strobes++;
          check(strobes == 0, $sformatf(
                "no trim strobe after the switch's own (%0d seen), the window's event is dropped",
                strobes
                ));
        end
        switch_mode_now(outgoing);
      end
      read_working_set_all();
      read_plane_status();
    endtask

    // A mode switch or a calibration reset while an acquisition pass is in the solver. Its event
    // must be dropped at E + CAL_EVENT because its generation is gone.
    task cut_pass(bit cal_reset);
      longint base;
      longint cut;
      bit [31:0] data;
      int outgoing = sb.model.mode;
      int strobes = 0;
      string what = "mode switch";
      if (cal_reset) what = "calibration reset";
      for (int i = 0; i < 40; i++) begin
        wait_decisions(1);
        if (sb.model.last_decision.solved[0] || sb.model.last_decision.solved[1]) break;
      end
      base = sb.model.last_decision.last;
      if (!(sb.model.last_decision.solved[0] || sb.model.last_decision.solved[1])) begin
        note("no acquisition pass completed within 40 windows");
        return;
      end
      wr(ADDR_ERR, 32'h3F);
      flags.clear();
      if (cal_reset) wr(ADDR_CTRL, 32'h2);
      else wr(ADDR_MODE, {30'b0, 1'b0, 1'(1 - outgoing)});
      cut = last_apb_slot();
      if (!cal_reset) begin
        wait_switch_taken(600);
        env.fe.set_mode(1'(sb.model.mode), identity_map());
      end
      wait_slot(base + EVENT_EDGE + 60);
      note($sformatf("%s written at E + %0d while a pass is solved", what, cut - base));
      if (cut + 2 < base + EVENT_EDGE) begin
        rd(ADDR_ERR, data);
        check(data[ERR_AUTO_DROPPED], "the pass's event is dropped, its generation is gone");
        foreach (flags.strobe_edges[i]) if (flags.strobe_edges[i] > slot_edge(cut + 8)) strobes++;
        check(strobes == 0, $sformatf("no strobe of the pass after the %s (%0d seen)", what, strobes
              ));
      end
      if (!cal_reset) switch_mode_now(outgoing);
    endtask

    // A mode switch while the skew write-backs of a tracker update are in flight. Lanes whose
    // write-back comes after the switch keep the skew they had at the read point.
    task cut_tracker();
      longint base;
      longint e;
      longint taken;
      int old_skew[LANES];
      bit busy;
      int outgoing = sb.model.mode;
      bit [31:0] data;
      for (int i = 0; i < 60; i++) begin
        wait_decisions(1);
        if (sb.model.last_decision.tracker_ran[0]) break;
      end
      base = sb.model.last_decision.last;
      if (!sb.model.last_decision.tracker_ran[0]) begin
        note("no tracker update within 60 windows");
        return;
      end
      for (int l = 0; l < LANES; l++) begin
        rd(BASE_SKEW + 4 * l, data);
        old_skew[l] = int'(data);
      end
      e = slot_edge(base + WRITE_EDGE + 2 * longint'(LANES) + longint'(rng.range(1, LANES - 2)));
      model_sync();
      busy = sb.model.event_busy;
      wr_at(ADDR_MODE, {30'b0, 1'b0, 1'(1 - outgoing)}, e);
      wait_switch_taken(600);
      taken = sb.model.commits[$].slot;
      env.fe.set_mode(1'(sb.model.mode), identity_map());
      note($sformatf("mode switch during the skew write-backs, taken on slot E + %0d", taken - base
           ));
      wait_slot(base + EVENT_EDGE + 20);
      switch_mode_now(outgoing);
      wait_slots(4);
      for (int l = 0; l < LANES; l++) begin
        rd(BASE_SKEW + 4 * l, data);
        if (!busy && base + WRITE_EDGE + 2 * longint'(LANES) + longint'(l) > taken)
          check(int'(data) == old_skew[l], $sformatf(
                "SKEW[%0d] %0d kept, its write-back came after the switch (read point %0d)",
                l,
                int'(data),
                old_skew[l]
                ));
      end
    endtask

    task rounds();
      for (int i = 0; i < 3; i++) load_in_flight();
      for (int where = 0; where < 3; where++) begin
        cut_in_flight(0, where);
        wait_decisions(2);
      end
      for (int where = 0; where < 3; where++) begin
        cut_in_flight(1, where);
        wait_decisions(3);
      end
    endtask

    virtual task body();
      env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
      env.fe.noise_rms = 1.0;
      tone_inputs(1500.0);
      env.traffic.sync_period = 0;
      hw_reset();
      wr(ADDR_ACQ_SETTLED, 2);
      wr(ADDR_ACQ_PASSES, 4);
      set_est(1, 6, 7);
      cut_pass(0);
      cut_pass(1);
      wait_decisions(4);
      rounds();
      wr(ADDR_ACQ_PASSES, 1);
      cut_tracker();
      rounds();
      switch_mode_now(1);
      cut_pass(0);
      wait_decisions(4);
      rounds();
      cut_tracker();
      model_sync();
      note($sformatf(
           "%0d write-backs stored, %0d dropped, %0d automatic events accepted, %0d dropped",
           sb.model.stored_writes,
           sb.model.dropped_writes,
           sb.model.auto_accepted,
           sb.model.auto_dropped
           ));
      check(sb.model.dropped_writes > 0, "write-backs were dropped by the requests in flight");
    endtask
  endclass

  // 22. CALIBRATION REGISTERS
  // Reset values, range checks, read-only and unmapped words of the calibration plane, and a
  // capture refused while one runs
  class tic_test_cal_registers extends tic_cal_test;
    function new(virtual tic_tb_if vif, longint unsigned seed);
      super.new("cal_registers", vif, seed);
      watchdog_cycles = 200000;
    endfunction

    // Status words before the first window decision (slot 303)
    task reset_status();
      rd_expect(ADDR_QUAL_STATUS, 0);
      rd_expect(ADDR_QUAL_COUNT, 0);
      rd_expect(ADDR_EST_STATUS, 0);
      rd_expect(ADDR_OG_COUNT, 0);
      rd_expect(ADDR_SNAPSHOT, 0);
      rd_expect(ADDR_CAPTURE_CTRL, 0);
      for (int l = 0; l < LANES; l++) rd_expect(BASE_ACQ_EST + 4 * l, 0);
      for (int q = 0; q < 6; q++)
        for (int w = 0; w < 3; w++) rd_expect(BASE_SNAP + 'h200 * q + 16 * (LANES - 1) + 4 * w, 0);
      check(slot_now() < 300, "status words read before the first decision");
    endtask

    task reset_values();
      rd_expect(ADDR_CAPTURE_CTRL, 0);
      rd_expect(ADDR_EST_CTRL, 32'h0000_0D18);
      rd_expect(ADDR_EST_WINDOW, 8);
      rd_expect(ADDR_EST_SIGMA2, 0);
      rd_expect(ADDR_QUAL_BW_LO, 131);
      rd_expect(ADDR_QUAL_BW_HI, 32768);
      rd_expect(ADDR_QUAL_LAG, 6144);
      rd_expect(ADDR_QUAL_POWER, 1024);
      rd_expect(ADDR_QUAL_CLIP, 16);
      rd_expect(ADDR_QUAL_VAR, 32768);
      rd_expect(ADDR_QUAL_SPREAD, 16384);
      rd_expect(ADDR_TRACK_GAIN, 32'h0000_0C01);
      rd_expect(ADDR_OG_GAIN, 32'h0009_0101);
      rd_expect(ADDR_ACQ_PASSES, 3);
      rd_expect(ADDR_ACQ_SETTLED, 16);
      rd_expect(ADDR_TRIM_THRESHOLD, 3146);
      rd_expect(ADDR_LEARN_PERIOD, 16);
      rd_expect(ADDR_LEARN_SHIFT, 2);
      for (int i = 0; i < 6; i++) begin
        rd_expect(BASE_WEIGHT_SINGLE + 4 * i, (i == 0) ? 4096 : 0);
        rd_expect(BASE_WEIGHT_DUAL + 4 * i, (i == 0) ? 4096 : 0);
      end
      for (int i = 0; i < 3; i++) begin
        rd_expect(BASE_FILTER_SINGLE + 4 * i, (i == 0) ? 4096 : 0);
        rd_expect(BASE_FILTER_DUAL + 4 * i, (i == 0) ? 4096 : 0);
      end
    endtask

    // Writes that complete with PSLVERR and leave the register as it was
    task refused_writes();
      int unmapped[$] = '{
          'h1054,
          'h10FC,
          'h1104,
          'h1318,
          'h131C,
          'h134C,
          'h135C,
          'h1FFC,
          'h200C,
          'h2C00,
          'h3000,
          'h4048,
          'h4050,
          'hC000,
          'hFFFC
      };
      int read_only[$] = '{
          ADDR_QUAL_STATUS,
          ADDR_QUAL_COUNT,
          ADDR_EST_STATUS,
          ADDR_OG_COUNT,
          BASE_ACQ_EST,
          BASE_SNAP,
          BASE_SNAP + 'h804,
          BASE_CAPTURE
      };
      int half_words[$] = '{
          ADDR_QUAL_BW_LO,
          ADDR_QUAL_BW_HI,
          ADDR_QUAL_LAG,
          ADDR_QUAL_CLIP,
          ADDR_QUAL_VAR,
          ADDR_QUAL_SPREAD
      };
      bit [31:0] data;
      if (LANES < 32) begin
        unmapped.push_back(BASE_ACQ_EST + 4 * LANES);
        unmapped.push_back(BASE_SNAP + 16 * LANES);
        unmapped.push_back(BASE_CAPTURE + 4 * (LANES / 2));
        unmapped.push_back(BASE_CAPTURE + 4 * 17);
      end
      foreach (unmapped[i]) begin
        rd(unmapped[i], data, 1'b1);
        wr(unmapped[i], rng.next32(), 1'b1);
      end
      foreach (unmapped[i]) if (unmapped[i] >= BASE_CAPTURE) rd(unmapped[i], data, 1'b1);
      rd(BASE_CAPTURE, data, 1'b1);
      foreach (read_only[i]) wr(read_only[i], 32'h0, 1'b1);
      wr(ADDR_EST_CTRL, 32'h0000_0D06, 1'b1);  // BETA_K 3
      wr(ADDR_EST_CTRL, 32'h0000_0D2A, 1'b1);  // BETA_K 21
      wr(ADDR_EST_CTRL, 32'h0000_0310, 1'b1);  // BLOCK_LOG2 3
      wr(ADDR_EST_CTRL, 32'h0000_1110, 1'b1);  // BLOCK_LOG2 17
      wr(ADDR_EST_CTRL, 32'h0000_0D50, 1'b1);
      wr(ADDR_EST_CTRL, 32'h0200_0D10, 1'b1);
      if (LANES < 32) wr(ADDR_EST_CTRL, {11'b0, 5'(LANES), 16'h0D10}, 1'b1);
      wr(ADDR_EST_WINDOW, 7, 1'b1);
      wr(ADDR_EST_WINDOW, 17, 1'b1);
      wr(ADDR_EST_WINDOW, 32'h28, 1'b1);
      foreach (half_words[i]) wr(half_words[i], 32'h0001_0000, 1'b1);
      wr(ADDR_TRACK_GAIN, 32'h0000_0304, 1'b1);
      wr(ADDR_TRACK_GAIN, 32'h0000_0C24, 1'b1);
      wr(ADDR_OG_GAIN, 32'h0000_0211, 1'b1);
      wr(ADDR_OG_GAIN, 32'h0000_1201, 1'b1);
      wr(ADDR_OG_GAIN, 32'h0009_0100, 1'b1);  // OFFSET_SHIFT 0
      wr(ADDR_OG_GAIN, 32'h0009_0001, 1'b1);  // GAIN_SHIFT 0
      wr(ADDR_OG_GAIN, 32'h0019_0101, 1'b1);
      wr(ADDR_ACQ_PASSES, 0, 1'b1);
      wr(ADDR_ACQ_PASSES, 16, 1'b1);
      wr(ADDR_ACQ_SETTLED, 256, 1'b1);
      wr(ADDR_TRIM_THRESHOLD, 1047, 1'b1);
      wr(ADDR_TRIM_THRESHOLD, 31458, 1'b1);
      wr(ADDR_LEARN_PERIOD, 0, 1'b1);
      wr(ADDR_LEARN_PERIOD, 256, 1'b1);
      wr(ADDR_LEARN_SHIFT, 16, 1'b1);
      wr(ADDR_SNAPSHOT, 8, 1'b1);
      wr(ADDR_CAPTURE_CTRL, 8, 1'b1);
      wr(ADDR_CAPTURE_CTRL, 32'h200, 1'b1);
      wr(BASE_WEIGHT_SINGLE + 4, 32'h0000_8000, 1'b1);
      wr(BASE_WEIGHT_DUAL + 8, 32'hFFFF_7FFF, 1'b1);
      wr(BASE_FILTER_SINGLE, 32'h0001_0000, 1'b1);
      wr(BASE_FILTER_DUAL + 8, 32'h8000_0000, 1'b1);
      reset_values();
    endtask

    // Every field takes its legal values and reads them back
    task legal_writes();
      for (int i = 0; i < 40; i++) begin
        int pick = rng.range(0, 9);
        bit [31:0] value;
        int address;
        case (pick)
          0: begin
            address = ADDR_EST_CTRL;
            value = {
              7'b0,
              1'(rng.range(0, 1)),
              3'b0,
              5'(rng.range(0, LANES - 1)),
              3'b0,
              5'(rng.range(4, 16)),
              2'b0,
              5'(rng.range(4, 20)),
              1'(rng.range(0, 1))
            };
          end
          1: begin
            address = ADDR_EST_WINDOW;
            value   = 32'(rng.range(8, 16));
          end
          2: begin
            address = ADDR_EST_SIGMA2 + 4 * rng.range(0, 7);
            value = (address == ADDR_EST_SIGMA2 || address == ADDR_QUAL_POWER) ? rng.next32() :
                32'(rng.range(0, 65535));
          end
          3: begin
            int init = rng.range(0, 31);
            address = ADDR_TRACK_GAIN;
            value   = {19'b0, 5'(rng.range(init, 31)), 3'b0, 5'(init)};
          end
          4: begin
            address = ADDR_OG_GAIN;
            value = {
              12'b0, 4'(rng.range(0, 15)), 4'b0, 4'(rng.range(1, 15)), 4'b0, 4'(rng.range(1, 15))
            };
          end
          5: begin
            address = ADDR_ACQ_PASSES;
            value   = 32'(rng.range(1, 15));
          end
          6: begin
            address = ADDR_TRIM_THRESHOLD;
            value   = 32'(rng.range(1048, 31457));
          end
          7: begin
            address = ADDR_LEARN_PERIOD;
            value   = 32'(rng.range(1, 255));
          end
          8: begin
            address = BASE_WEIGHT_SINGLE + 4 * rng.range(0, 5) + 'h20 * rng.range(0, 1);
            value   = 32'(rng.range(-32768, 32767));
          end
          default: begin
            address = BASE_FILTER_SINGLE + 4 * rng.range(0, 2) + 'h10 * rng.range(0, 1);
            value   = 32'(rng.range(-32768, 32767));
          end
        endcase
        wr(address, value);
        rd_expect(address, value);
      end
      wr(ADDR_ACQ_SETTLED, 0);
      rd_expect(ADDR_ACQ_SETTLED, 0);
      wr(ADDR_LEARN_SHIFT, 15);
      rd_expect(ADDR_LEARN_SHIFT, 15);
    endtask

    // A capture armed at once: reads refused until DONE, a second write refused while it runs
    task capture_refusal();
      bit [31:0] data;
      wr(ADDR_ERR, 32'h3F);
      wr(ADDR_CAPTURE_CTRL, 32'h1);
      rd(ADDR_CAPTURE_CTRL, data);
      check(data[0] && !data[8], $sformatf("CAPTURE_CTRL %08h: armed, not done", data));
      rd(BASE_CAPTURE + 128 * 3, data, 1'b1);
      wr(ADDR_CAPTURE_CTRL, 32'h5);
      rd(ADDR_ERR, data);
      check(data[ERR_CAPTURE_REFUSED], "a write of CAPTURE_CTRL while a capture runs is refused");
      rd(ADDR_CAPTURE_CTRL, data);
      check(!data[2], "the refused write changed nothing");
      wait_slots(300);
      rd(ADDR_CAPTURE_CTRL, data);
      check(!data[0] && data[8], $sformatf("CAPTURE_CTRL %08h: done", data));
      rd(ADDR_IRQ_STATUS, data);
      check(data[IRQ_BIT_CAPTURE_DONE], "CAPTURE_DONE set");
      for (int i = 0; i < 20; i++) begin
        int f = rng.range(0, 255);
        peek(BASE_CAPTURE + 128 * f + 4 * rng.range(0, LANES / 2 - 1));
        peek(BASE_CAPTURE + 128 * f + 4 * 16);
        if (LANES == 32) peek(BASE_CAPTURE + 128 * f + 4 * 17);
      end
    endtask

    virtual task body();
      default_traffic();
      env.traffic.sync_period = 70;
      hw_reset();
      reset_status();
      reset_values();
      refused_writes();
      legal_writes();
      capture_refusal();
      hw_reset();
      reset_status();
      reset_values();
    endtask
  endclass

  `include "tic_tests_cal.svh"
  `include "tic_tests_track.svh"
  `include "tic_tests_audit.svh"
  `include "tic_tests_settings.svh"
  `include "tic_tests_gls.svh"
  `include "tic_tests_review.svh"
  `include "tic_tests_release.svh"
  `include "tic_tests_hazards.svh"
  `include "tic_tests_fold.svh"
  `include "tic_tests_schedule.svh"
  `include "tic_tests_corner_end.svh"
  `include "tic_tests_qual.svh"

  // ENTRY
  task automatic run_test(virtual tic_tb_if vif);
    string name;
    int seed;
    tic_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "zero_coef";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("running %s with seed %0d, %0d lanes", name, seed, LANES);
    case (name)
      "zero_coef": begin
        tic_test_zero_coef t = new(vif, longint'(seed));
        test = t;
      end
      "coef_random": begin
        tic_test_coef_random t = new(vif, longint'(seed));
        test = t;
      end
      "ring_review": begin
        tic_test_ring_review t = new(vif, longint'(seed));
        test = t;
      end
      "static_accuracy": begin
        tic_test_static_accuracy t = new(vif, longint'(seed));
        test = t;
      end
      "static_trimmed": begin
        tic_test_static_trimmed t = new(vif, longint'(seed));
        test = t;
      end
      "checker_timing": begin
        tic_test_checker_timing t = new(vif, longint'(seed));
        test = t;
      end
      "mode_context": begin
        tic_test_mode_context t = new(vif, longint'(seed));
        test = t;
      end
      "trim_moves": begin
        tic_test_trim_moves t = new(vif, longint'(seed));
        test = t;
      end
      "lanes_flags": begin
        tic_test_lanes_flags t = new(vif, longint'(seed));
        test = t;
      end
      "reset_apb": begin
        tic_test_reset_apb t = new(vif, longint'(seed));
        test = t;
      end
      "cal_reset": begin
        tic_test_cal_reset t = new(vif, longint'(seed));
        test = t;
      end
      "switch_irq_timing": begin
        tic_test_switch_irq_timing t = new(vif, longint'(seed));
        test = t;
      end
      "stage_edges": begin
        tic_test_stage_edges t = new(vif, longint'(seed));
        test = t;
      end
      "og_loops": begin
        tic_test_og_loops t = new(vif, longint'(seed));
        test = t;
      end
      "qual_cases": begin
        tic_test_qual_cases t = new(vif, longint'(seed));
        test = t;
      end
      "param_changes": begin
        tic_test_param_changes t = new(vif, longint'(seed));
        test = t;
      end
      "switch_converged": begin
        tic_test_switch_converged t = new(vif, longint'(seed));
        test = t;
      end
      "msd_overflow": begin
        tic_test_msd_overflow t = new(vif, longint'(seed));
        test = t;
      end
      "og_drift": begin
        tic_test_og_drift t = new(vif, longint'(seed));
        test = t;
      end
      "snapshot_coherence": begin
        tic_test_snapshot t = new(vif, longint'(seed));
        test = t;
      end
      "inflight": begin
        tic_test_inflight t = new(vif, longint'(seed));
        test = t;
      end
      "cal_registers": begin
        tic_test_cal_registers t = new(vif, longint'(seed));
        test = t;
      end
      // tests of the calibration targets
      default: begin
        test = cal_test_for(name, vif, longint'(seed));
        if (test == null) test = track_test_for(name, vif, longint'(seed));
        if (test == null) test = audit_test_for(name, vif, longint'(seed));
        if (test == null) test = settings_test_for(name, vif, longint'(seed));
        if (test == null) test = gls_test_for(name, vif, longint'(seed));
        if (test == null) test = review_test_for(name, vif, longint'(seed));
        if (test == null) test = release_test_for(name, vif, longint'(seed));
        if (test == null) test = hazards_test_for(name, vif, longint'(seed));
        if (test == null) test = fold_test_for(name, vif, longint'(seed));
        if (test == null) test = schedule_test_for(name, vif, longint'(seed));
        if (test == null) test = corner_end_test_for(name, vif, longint'(seed));
        if (test == null) test = qual_test_for(name, vif, longint'(seed));
        if (test == null) $fatal(1, "unknown test %s", name);
      end
    endcase
    test.run();
  endtask

endpackage
