// Unit testbench of the tracker on random committed states, with the ring solve checked on its own.
module tic_track_tb;
  import tic_pkg::*;
  import tic_cal_model_pkg::*;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam int unsigned RANDOM_CASES = 300;
  localparam int unsigned DEADLINE = CAL_WRITE + 2 * LANES - 8 - CAL_DECIDE;
  localparam int unsigned TIMEOUT = 3000;
  localparam int unsigned MAX_DELAY = 24;  // extra latency of the testbench divider

  typedef struct {
    div_resp_t response;
    longint unsigned due;
  } pending_t;

  logic clk;
  logic rst_ni;
  logic read_point;
  gen_t gen;
  track_req_t req;
  msd_state_t msd;
  acc_t [LANES-1:0] power;
  track_result_t result;
  div_req_t div_req;
  div_resp_t div_resp;
  div_resp_t real_resp;
  div_resp_t model_resp;
  logic unused_user;

  bit random_divider;  // answer with random latency and out of order instead of tic_div
  longint unsigned cycle;
  pending_t pending[$];
  int unsigned errors;
  int unsigned cases;
  int unsigned updates;
  int unsigned late_updates;  // from a window that waited
  int unsigned skipped_reads;  // read points that ran no group
  int unsigned generation_changes;
  track_memory_t memory;
  int unsigned ring_checked;
  int unsigned worst_cycles[2];  // single, dual, with tic_div
  wide_t ring_seen[LANES];
  bit ring_valid[LANES];

  function automatic void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  tic_track u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .read_point_i(read_point),
      .gen_i       (gen),
      .req_i       (req),
      .msd_i       (msd.msd),
      .power_i     (power),
      .result_o    (result),
      .div_o       (div_req),
      .div_i       (div_resp)
  );

  tic_div #(
      .USER_W(1)
  ) u_div (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .req_i (div_req),
      .user_i(1'b0),
      .resp_o(real_resp),
      .user_o(unused_user)
  );

  assign div_resp = random_divider ? model_resp : real_resp;

  // TESTBENCH DIVIDER
  // Each request is answered after a random delay, at most one answer per cycle, the oldest due first
  // or, one time in four, the newest due, so answers also overtake each other.
  initial
    forever begin
      @(posedge clk);
      cycle++;
      if (rst_ni && div_req.valid && random_divider) begin
        pending_t entry;
        entry.response = divide(div_req);
        entry.due = cycle + longint'($urandom_range(MAX_DELAY));
        pending.push_back(entry);
      end
      #0.1ns;
      model_resp = '0;
      begin
        automatic int chosen = -1;
        foreach (pending[i]) begin
          if (pending[i].due <= cycle) begin
            if (chosen < 0 || $urandom_range(3) == 0) chosen = i;
          end
        end
        if (chosen >= 0) begin
          model_resp = pending[chosen].response;
          pending.delete(chosen);
        end
      end
    end

  // RING PROBE
  // Item i of the stream of a group carries r((i - 2) mod K).
  initial
    forever begin
      @(posedge clk);
      if (rst_ni && u_dut.u_ring.r_valid_q) begin
        automatic int unsigned ways = u_dut.u_ring.dual_q ? LANES / 2 : LANES;
        automatic int unsigned channel = (int'(u_dut.u_ring.r_item_q) + ways - 2) % ways;
        automatic lane_idx_t   lane = lane_idx_t'((u_dut.u_ring.group_q ? ways : 0) + channel);
        ring_seen[lane]  = wide_t'(u_dut.u_ring.r_q);
        ring_valid[lane] = 1'b1;
      end
    end

  // CHECKS
  // 2 r(m) - r(m - 1) - r(m + 1) = y'(m), except for the floors of the two means, which leave
  // -(S1(K - 1) + S2(K - 1)) at m = 0 and S2(K - 1) at m = 1, each in [0, K).
  function automatic void check_ring(string name, wide_t ring[LANES], wide_t yring[LANES],
                                     bit from_rtl);
    int unsigned ways = req.mode == MODE_DUAL ? LANES / 2 : LANES;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (!result.valid[g]) continue;
      for (int unsigned m = 0; m < ways; m++) begin
        int unsigned base = g * ways;
        wide_t residual = 2 * ring[base+m] - ring[base+(m+ways-1)%ways] -
            ring[base+(m+1)%ways] - yring[base+m];
        bit ok = m == 0 ? residual <= 0 && residual > -2 * wide_t'(ways) :
            m == 1 ? residual >= 0 && residual < wide_t'(ways) : residual == 0;
        if (from_rtl && !ring_valid[base+m]) begin
          fail($sformatf("%s: r of lane %0d was not seen", name, base + m));
        end else if (!ok) begin
          fail($sformatf(
               "%s: %s ring equation at lane %0d is off by %0d",
               name,
               from_rtl ? "RTL" : "model",
               base + m,
               residual
               ));
        end
        ring_checked += int'(from_rtl);
      end
    end
  endfunction

  // A read point at which no group runs, as after a window that fails qualification
  task automatic skip_read();
    wide_t ring [LANES];
    wide_t yring[LANES];
    void'(model_track(memory, 1'b0, req, msd.msd, power, ring, yring));
    read_point = 1'b1;
    @(posedge clk);
    #0.1ns;
    read_point = 1'b0;
    skipped_reads++;
  endtask

  // A new generation, which drops the window that waits
  task automatic change_generation();
    gen = gen + 1'b1;
    model_track_drop(memory);
    generation_changes++;
    @(posedge clk);
    #0.1ns;
  endtask

  // A full turn of the count, one change per cycle, which leaves the generation at its old value
  task automatic wrap_generation();
    repeat (1 << GEN_W) begin
      gen = gen + 1'b1;
      @(posedge clk);
      #0.1ns;
    end
    model_track_drop(memory);
    generation_changes++;
  endtask

  // expect_late is the number of groups that the case must update from a window that waited, or -1
  // when any number will do.
  task automatic run_case(string name, int expect_late = -1, bit change_in_run = 1'b0);
    wide_t ring[LANES];
    wide_t yring[LANES];
    bit waited[GROUPS] = memory.waits;
    track_result_t expected = model_track(memory, 1'b1, req, msd.msd, power, ring, yring);
    int unsigned cycles = 1;  // start is high in cycle 0
    int unsigned took = 0;
    int unsigned change_at = $urandom_range(DEADLINE / 2, 1);
    bit dual = req.mode == MODE_DUAL;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (waited[g] && req.shift[g] >= TRACK_LATE_SHIFT && group_present(req.mode, req.groups, g))
        took++;
    end
    if (expect_late >= 0 && took != expect_late) begin
      fail($sformatf(
           "%s: the model takes %0d waiting windows, the case expects %0d", name, took, expect_late
           ));
    end
    late_updates += took;
    foreach (ring_valid[l]) ring_valid[l] = 1'b0;
    req.start  = 1'b1;
    read_point = 1'b1;
    @(posedge clk);
    #0.1ns;
    req.start  = 1'b0;
    read_point = 1'b0;
    // A generation change while the run is busy, or after a run that ended first, drops the window
    // that the run keeps.
    while (!result.done && cycles < TIMEOUT) begin
      @(posedge clk);
      #0.1ns;
      cycles++;
      if (change_in_run && cycles == change_at) begin
        gen = gen + 1'b1;
        model_track_drop(memory);
        generation_changes++;
      end
    end
    if (change_in_run && cycles < change_at) change_generation();
    cases++;
    if (cycles >= TIMEOUT) begin
      fail($sformatf("%s: no done", name));
      return;
    end
    @(negedge clk);
    if (!random_divider) begin
      if (cycles > worst_cycles[dual]) worst_cycles[dual] = cycles;
      if (cycles > DEADLINE) begin
        fail($sformatf(
             "%s: done %0d cycles after start, the schedule allows %0d", name, cycles, DEADLINE));
      end
    end
    expected.done = 1'b0;
    begin
      track_result_t got = result;
      got.done = 1'b0;
      if (got != expected) begin
        fail($sformatf(
             "%s: result differs from the model (valid %b, expected %b)",
             name,
             got.valid,
             expected.valid
             ));
        for (int unsigned l = 0; l < LANES; l++) begin
          if (got.skew[l] != expected.skew[l] || got.frac[l] != expected.frac[l]) begin
            $display("  lane %0d: d %0d frac %0d, expected %0d frac %0d", l, int'(got.skew[l]),
                     int'(got.frac[l]), int'(expected.skew[l]), int'(expected.frac[l]));
          end
        end
      end
    end
    updates += $countones(result.valid);
    check_ring(name, ring, yring, 1'b0);
    check_ring(name, ring_seen, yring, 1'b1);
  endtask

  // STATES
  // Weights and filter taps in 2^-12, the K = 32 set of the estimator notes and random ones
  function automatic void coefficients();
    track_coef_t defaults[WEIGHTS] = '{4096, 3559, -2224, -532, 455, 0};
    for (int unsigned i = 0; i < WEIGHTS; i++) begin
      req.weight[i] = $urandom_range(1) != 0 ? defaults[i] : track_coef_t'($urandom());
    end
    for (int unsigned i = 0; i < FILTER_TAPS; i++) begin
      req.filter[i] = $urandom_range(1) != 0 ? track_coef_t'(i == 0 ? 4096 : i == 1 ? 1024 : -300) :
          track_coef_t'($urandom());
    end
  endfunction

  // Powers near a common level and MSDs near kappa (P(c) + P(c - L)), so D_L is small as in use
  function automatic void physical_state(int unsigned ways);
    longint unsigned level = 64'(1) << $urandom_range(44, 24);
    for (int unsigned l = 0; l < LANES; l++) begin
      power[l] = acc_t'(level + level / 1000 * $urandom_range(40));
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      int unsigned base = l / ways * ways;
      for (int unsigned lag = 0; lag < LAGS; lag++) begin
        longint unsigned pair = 64'(power[l]) + 64'(power[base+(l-base+ways-lag-1)%ways]);
        longint unsigned mean = pair / 16 * 64'(lag + 2);
        msd.msd[l][lag] = acc_t'(mean + mean / 2000 * $urandom_range(20));
      end
    end
  endfunction

  function automatic acc_t random_value();
    return acc_t'({$urandom(), $urandom()} >> $urandom_range(63, 16));
  endfunction

  function automatic void random_state();
    for (int unsigned l = 0; l < LANES; l++) begin
      power[l] = random_value();
      for (int unsigned lag = 0; lag < LAGS; lag++) msd.msd[l][lag] = random_value();
    end
  endfunction

  // A mode change comes with a new generation, as in use.
  task automatic random_request();
    int unsigned ways;
    mode_e mode = $urandom_range(1) != 0 ? MODE_DUAL : MODE_SINGLE;
    if (mode != req.mode) change_generation();
    req = '0;
    msd = '0;
    power = '0;
    req.mode = mode;
    ways = req.mode == MODE_DUAL ? LANES / 2 : LANES;
    req.groups = GROUPS'($urandom_range(3));
    if ($urandom_range(9) != 0 && req.groups == '0) req.groups = 2'b01;
    coefficients();
    for (int unsigned g = 0; g < GROUPS; g++) begin
      unique case ($urandom_range(
          3
      ))
        0: req.shift[g] = 5'($urandom());
        1: req.shift[g] = 5'($urandom_range(3));
        default: req.shift[g] = 5'($urandom_range(12, 4));
      endcase
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      int unsigned pick = $urandom_range(7);
      req.skew[l] = pick == 0 ? SKEW_MAX :
          pick == 1 ? SKEW_MIN : skew_t'($urandom_range(2 * 31457) - 31457);
      req.frac[l] = TRACK_FRAC'($urandom());
    end
    if ($urandom_range(2) == 0) random_state();
    else physical_state(ways);
    // Zero power or zero lag-1 MSD in a group leaves it unchanged.
    if ($urandom_range(11) == 0) begin
      for (int unsigned l = 0; l < ways; l++) power[l] = '0;
    end
    if ($urandom_range(11) == 0) begin
      for (int unsigned l = LANES - ways; l < LANES; l++) msd.msd[l][0] = '0;
    end
    msd.count = '1;
    msd.valid = '1;
  endtask

  // Reset in the middle of an update, then an update that starts in the first cycle after the reset
  task automatic reset_case(int unsigned index);
    random_request();
    req.start  = 1'b1;
    read_point = 1'b1;
    @(posedge clk);
    #0.1ns;
    req.start  = 1'b0;
    read_point = 1'b0;
    repeat ($urandom_range(DEADLINE)) @(posedge clk);
    #0.1ns;
    rst_ni = 1'b0;
    gen = '0;
    pending.delete();
    model_track_drop(memory);
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #0.1ns;
    rst_ni = 1'b1;
    random_request();
    run_case($sformatf("update after reset %0d", index));
  endtask

  // Every group asked for, at the given gain shifts, on a fresh state
  task automatic directed_request(mode_e mode, logic [4:0] shift0, logic [4:0] shift1);
    if (mode != req.mode) change_generation();
    req = '0;
    req.mode = mode;
    req.groups = mode == MODE_DUAL ? 2'b11 : 2'b01;
    req.shift = {shift1, shift0};
    coefficients();
    for (int unsigned l = 0; l < LANES; l++) begin
      req.skew[l] = skew_t'($urandom_range(40000) - 20000);
      req.frac[l] = TRACK_FRAC'($urandom());
    end
    physical_state(mode == MODE_DUAL ? LANES / 2 : LANES);
    msd.count = '1;
    msd.valid = '1;
  endtask

  // DIRECTED LATE RUNS
  // A late window is taken by the next read point of its group only, and only when the read point
  // before it ran the group too, early or late. A read point that runs nothing (a failed window) or a
  // change of the generation, even one that brings the count back, drops the windows on both sides.
  task automatic late_runs();
    directed_request(MODE_SINGLE, 5'd8, 5'd8);
    run_case("late run with nothing waiting", 0);
    directed_request(MODE_SINGLE, 5'd8, 5'd8);
    run_case("late run after the first run", 0);
    directed_request(MODE_SINGLE, 5'd8, 5'd8);
    run_case("late run taking the window before", 1);
    skip_read();
    directed_request(MODE_SINGLE, 5'd8, 5'd8);
    run_case("late run after a failed window", 0);
    directed_request(MODE_SINGLE, 5'd8, 5'd8);
    run_case("late run on the window after the failed one", 0);
    directed_request(MODE_SINGLE, 5'd8, 5'd8);
    run_case("late run with runs on both sides of the window", 1);
    change_generation();
    directed_request(MODE_SINGLE, 5'd9, 5'd9);
    run_case("late run after a generation change", 0);
    directed_request(MODE_SINGLE, 5'd9, 5'd9);
    run_case("late run on the first window after a generation change", 0);
    directed_request(MODE_SINGLE, 5'd9, 5'd9);
    run_case("late run on the second window after a generation change", 1);
    directed_request(MODE_SINGLE, 5'd3, 5'd3);
    run_case("early run after a late one", 0);
    directed_request(MODE_SINGLE, 5'd8, 5'd8);
    run_case("first late run after an early one", 0);
    directed_request(MODE_SINGLE, 5'd8, 5'd8);
    run_case("late run after an early run two windows before", 1);
    directed_request(MODE_DUAL, 5'd10, 5'd2);
    run_case("dual, group 0 late, group 1 early", 0);
    directed_request(MODE_DUAL, 5'd10, 5'd10);
    run_case("dual, first window after the mode switch", 0);
    directed_request(MODE_DUAL, 5'd11, 5'd11);
    run_case("dual, both groups take, then a generation change", 2, 1'b1);
    directed_request(MODE_DUAL, 5'd11, 5'd11);
    run_case("dual, after a generation change within a run", 0);
    skip_read();
    skip_read();
    directed_request(MODE_DUAL, 5'd11, 5'd11);
    run_case("dual, after two failed windows", 0);
    wrap_generation();
    directed_request(MODE_DUAL, 5'd11, 5'd11);
    run_case("dual, after a full turn of the generation", 0);
    directed_request(MODE_DUAL, 5'd11, 5'd11);
    run_case("dual, first window after a full turn", 0);
    directed_request(MODE_DUAL, 5'd11, 5'd11);
    run_case("dual, second window after a full turn", 2);
    directed_request(MODE_DUAL, 5'd11, 5'd11);
    req.groups = 2'b01;
    run_case("dual, group 1 not run", 1);
    directed_request(MODE_DUAL, 5'd11, 5'd11);
    run_case("dual, group 1 back", 1);
    directed_request(MODE_DUAL, 5'd11, 5'd11);
    run_case("dual, group 1 on the window after its gap", 1);
    directed_request(MODE_DUAL, 5'd11, 5'd11);
    run_case("dual, both groups take again", 2);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    random_divider = 1'b0;
    cycle = 0;
    req = '0;
    msd = '0;
    power = '0;
    gen = '0;
    read_point = 1'b0;
    model_track_drop(memory);
    rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    #0.1ns;
    rst_ni = 1'b1;
    repeat (2) @(posedge clk);
    #0.1ns;

    late_runs();
    for (int unsigned i = 0; i < RANDOM_CASES; i++) begin
      // tic_div sees every request too, so its answers must be over before it is switched in. A
      // late update can end right after its last answer.
      repeat (64) @(posedge clk);
      #0.1ns;
      random_divider = i % 2 == 1;
      if (i % 20 == 19) begin
        reset_case(i);
      end else begin
        random_request();
        unique case ($urandom_range(
            9
        ))
          0: skip_read();
          1: change_generation();
          default: ;
        endcase
        run_case($sformatf("random case %0d", i), -1, $urandom_range(15) == 0);
      end
      repeat ($urandom_range(3)) @(posedge clk);
      #0.1ns;
    end
    repeat (40) @(posedge clk);

    if (pending.size() != 0) begin
      fail($sformatf("%0d divisions without an answer", pending.size()));
    end
    $display(
        "tic_track_tb (M = %0d): %0d windows, %0d group updates, %0d ring equations, %0d errors",
        LANES, cases, updates, ring_checked, errors);
    $display(
        "  late runs: %0d updates from a window that waited, %0d read points without a run, %0d generation changes",
        late_updates, skipped_reads, generation_changes);
    $display(
        "  cycles from start to done with tic_div, schedule allows %0d: K = %0d %0d, 2 x K = %0d %0d",
        DEADLINE, LANES, worst_cycles[0], LANES / 2, worst_cycles[1]);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
