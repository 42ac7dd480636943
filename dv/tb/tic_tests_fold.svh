// FOLD OF A CANCELLED MOVE ON A MODE SWITCH

class tic_test_fold_switch extends tic_test;
  localparam longint SETTLE = 4;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("fold_switch", vif, seed);
    watchdog_cycles = 40000;
  endfunction

  // Two writes back to back, the first completing at edge e and the second three edges later
  task write_pair_at(int first_addr, bit [31:0] first_data, int second_addr, bit [31:0] second_data,
                     longint e);
    real idle = env.apb.idle_chance;
    wr_at(first_addr, first_data, e);
    env.apb.idle_chance = 0.0;
    wr(second_addr, second_data);
    env.apb.idle_chance = idle;
    check(env.apb.last_edge == e + 3, $sformatf(
          "write of 0x%04h completes at edge %0d (%0d)", second_addr, e + 3, env.apb.last_edge));
  endtask

  function bit landed_on(longint n);
    foreach (sb.model.commits[i])
    if (sb.model.commits[i].slot == n && sb.model.commits[i].landed) return 1;
    return 0;
  endfunction

  function bit strobed_on(longint n);
    foreach (flags.strobe_edges[i]) if (flags.strobe_edges[i] == slot_edge(n + 1)) return 1;
    return 0;
  endfunction

  // Output beats of slots first to last that carry the discontinuity flag
  function int flagged_slots(longint first, longint last);
    return flags.flagged_between(slot_edge(first + PIPE_LATENCY), slot_edge(last + PIPE_LATENCY));
  endfunction

  // A move on one channel is strobed on slot t and lands on L = t + 1 + S. A calibration reset
  // request reaches the contexts on the sync slot f of a switch, with t < f <= L, so the switch
  // holds it back and it is taken on f + 1 in the new mode.
  task fold_case(longint offset);
    lane_map_t map = identity_map();
    bit [31:0] data;
    int first = sb.model.mode;
    int other = 1 - first;
    int lane = rng.range(1, LANES / 2 - 1);
    int old_code;
    int new_code;
    int step;
    int skew;
    int want;
    int want_esq;
    int seen;
    int flagged;
    longint accept;
    longint strobe;
    longint land;
    longint switch_slot;
    longint back_slot;
    longint request;
    string what;

    // Skew of one channel, and its held pair from the registers of the first mode
    wr(BASE_SKEW_STAGE + 4 * lane, 32'((rng.chance(0.5) ? 1 : -1) * rng.range(2000, 20000)));
    apply_now(3'b100);
    rd(BASE_SKEW + 4 * lane, data);
    skew = $signed(data);
    rd(BASE_TRIM_CODE + 4 * lane, data);
    old_code = int'(data);
    rd(BASE_TRIM_STEP + 4 * lane, data);
    step = int'(data);
    new_code = old_code + (rng.chance(0.5) ? 1 : -1) * rng.range(1, 8);
    if (new_code < 1 || new_code > 126) new_code = old_code + (old_code < 64 ? 5 : -5);
    want = clamp_skew(longint'(skew) - (longint'(new_code) - longint'(old_code)) * longint'(step));
    want_esq = skew_square_of(want);
    wr(BASE_TRIM_STAGE + 4 * lane, 32'(new_code));
    wr(ADDR_ERR, 32'hF);
    wait_slots(4);

    // Move, then the switch and the reset request
    flags.clear();
    wr(ADDR_TRIM_MOVE, 32'h1);
    accept = last_apb_slot();
    strobe = accept + MOVE_PREP;
    land = strobe + 1 + SETTLE;
    switch_slot = strobe + offset;
    what = $sformatf("switch on slot %0d, strobe %0d, landing %0d", switch_slot, strobe, land);
    note(what);
    env.traffic.sync_at(slot_edge(switch_slot));
    env.fe.schedule_mode(slot_edge(switch_slot), 1'(other), map);
    request = slot_edge(switch_slot - 4);
    write_pair_at(ADDR_MODE, {30'b0, 1'b1, 1'(other)}, ADDR_CTRL, 32'h3, request);

    // The reset waits out the switch slot
    wait_slot(switch_slot + 2 + SETTLE + 30);
    model_sync();
    check(strobed_on(strobe), $sformatf("%s: move strobed on slot %0d", what, strobe));
    check(strobed_on(switch_slot) && strobed_on(switch_slot + 1), $sformatf(
          "%s: switch and reset strobed on consecutive slots", what));
    check(sb.model.mode == other, $sformatf("%s: mode %0d after the switch", what, other));
    check(sb.model.event_cal && sb.model.event_strobe_slot == switch_slot + 1, $sformatf(
          "%s: calibration reset taken on the slot after the switch (model %0d)",
          what,
          sb.model.event_strobe_slot
          ));
    check(!landed_on(land), $sformatf("%s: no landing commit on slot %0d", what, land));
    flagged = flagged_slots(switch_slot - 12, switch_slot + 14 + SETTLE);
    check(flagged == int'(SETTLE) + 4, $sformatf(
          "%s: %0d beats flagged, expected slots %0d to %0d only",
          what,
          flagged,
          switch_slot - 1,
          switch_slot + 2 + SETTLE
          ));
    rd(ADDR_ERR, data);
    check(!data[ERR_MOVE_REFUSED], $sformatf("%s: MOVE_REFUSED not set", what));
    for (int l = 0; l < LANES; l++) peek(BASE_TRIM_CODE + 4 * l);

    // Back to the first mode, which must hold the pair
    flags.clear();
    switch_at_sync(1'(first), map, back_slot);
    wait_slot(back_slot + 2 + SETTLE + 30);
    model_sync();
    flagged = flagged_slots(back_slot - 12, back_slot + 13 + SETTLE);
    check(flagged == int'(SETTLE) + 3, $sformatf(
          "%s: %0d beats flagged by the switch back, expected slots %0d to %0d only",
          what,
          flagged,
          back_slot - 1,
          back_slot + 1 + SETTLE
          ));
    check(sb.model.work[first].skew[lane] == want && sb.model.work[first].esq[lane] == want_esq,
          $sformatf("%s: model holds the pair of channel %0d", what, lane));
    for (int l = 0; l < LANES; l++) begin
      peek(BASE_SKEW + 4 * l);
      peek(BASE_ESQ + 4 * l);
      peek(BASE_TRIM_CODE + 4 * l);
    end
    rd(BASE_SKEW + 4 * lane, data);
    seen = $signed(data);
    check(seen == want, $sformatf(
          "%s: SKEW[%0d] %0d after the switch back, expected the held %0d", what, lane, seen, want
          ));
    rd(BASE_ESQ + 4 * lane, data);
    check(int'(data) == want_esq, $sformatf(
          "%s: ESQ[%0d] %0d, expected %0d", what, lane, int'(data), want_esq));
    rd(BASE_TRIM_CODE + 4 * lane, data);
    check(int'(data) == new_code, $sformatf(
          "%s: TRIM_CODE[%0d] %0d, expected %0d", what, lane, int'(data), new_code));
  endtask

  virtual task body();
    longint offsets[3] = '{2, 4, 1 + SETTLE};
    default_traffic();
    env.traffic.sync_period = 0;
    hw_reset();

    freeze(1);
    set_settle(int'(SETTLE));
    stage_random(LANES, 1, 400, 4000);
    apply_now(3'b111);
    wait_slots(20);

    // Landing ahead (switch armed before the strobe, then with it) and landing slot reached, in
    // an order that follows the seed
    for (int i = 0; i < 3; i++) fold_case(offsets[(i+int'(seed%3))%3]);
  endtask
endclass

function automatic tic_test fold_test_for(string name, virtual tic_tb_if vif,
                                          longint unsigned seed);
  if (name == "fold_switch") begin
    tic_test_fold_switch t = new(vif, seed);
    return t;
  end
  return null;
endfunction
