// Solver and tracker started in the same window on the shared divider, checked against the models and
// against the window schedule.
module tic_solve_track_tb;
  import tic_pkg::*;
  import tic_cal_model_pkg::*;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam int unsigned CASES = 200;
  localparam int unsigned SOLVE_DEADLINE = CAL_EVENT - 8 - CAL_DECIDE;
  localparam int unsigned TRACK_DEADLINE = CAL_WRITE + 2 * LANES - 8 - CAL_DECIDE;
  localparam int unsigned TIMEOUT = 2000;

  logic clk;
  logic rst_ni;
  solve_req_t solve_req;
  track_req_t track_req;
  msd_state_t msd;
  acc_t [LANES-1:0] power;
  gen_t gen;
  track_memory_t memory;
  mode_e last_mode;
  solve_result_t solve_result;
  track_result_t track_result;
  div_req_t track_div_req;
  div_resp_t track_div_resp;

  int unsigned errors;
  int unsigned cases;
  int unsigned worst_solve[2];  // single, dual
  int unsigned worst_track[2];
  int unsigned divisions;

  function automatic void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  tic_solve u_solve (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .req_i      (solve_req),
      .msd_i      (msd),
      .result_o   (solve_result),
      .track_div_i(track_div_req),
      .track_div_o(track_div_resp)
  );

  tic_track u_track (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .read_point_i(track_req.start),
      .gen_i       (gen),
      .req_i       (track_req),
      .msd_i       (msd.msd),
      .power_i     (power),
      .result_o    (track_result),
      .div_o       (track_div_req),
      .div_i       (track_div_resp)
  );

  initial
    forever begin
      @(posedge clk);
      if (rst_ni && u_solve.div_req.valid) divisions++;
    end

  // Committed state as in use, with powers near one level and MSDs near kappa (P(c) + P(c - L))
  function automatic void make_state(int unsigned ways);
    longint unsigned level = 64'(1) << $urandom_range(40, 26);
    for (int unsigned l = 0; l < LANES; l++) begin
      power[l] = acc_t'(level + level / 1000 * $urandom_range(40));
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      int unsigned base = l / ways * ways;
      for (int unsigned lag = 0; lag < LAGS; lag++) begin
        longint unsigned pair = 64'(power[l]) + 64'(power[base+(l-base+ways-lag-1)%ways]);
        longint unsigned mean = pair / 16 * 64'(lag + 2);
        msd.msd[l][lag] = acc_t'(mean + mean / 200 * $urandom_range(20));
      end
    end
    msd.count = '1;
    msd.valid = '1;
  endfunction

  task automatic run_case(int unsigned index);
    mode_e mode = $urandom_range(1) != 0 ? MODE_DUAL : MODE_SINGLE;
    int unsigned ways = mode == MODE_DUAL ? LANES / 2 : LANES;
    bit dual = mode == MODE_DUAL;
    solve_result_t solve_expected;
    track_result_t track_expected;
    wide_t ring[LANES];
    wide_t yring[LANES];
    int unsigned solve_cycles = 0;
    int unsigned track_cycles = 0;
    bit solve_seen = 1'b0;
    bit track_seen = 1'b0;

    make_state(ways);
    solve_req = '0;
    track_req = '0;
    solve_req.mode = mode;
    track_req.mode = mode;
    // One group acquires while the other tracks, or both units take every group as a stress.
    unique case ($urandom_range(
        2
    ))
      0: begin
        solve_req.groups = 2'b01;
        track_req.groups = 2'b10;
      end
      1: begin
        solve_req.groups = 2'b10;
        track_req.groups = 2'b01;
      end
      default: begin
        solve_req.groups = 2'b11;
        track_req.groups = 2'b11;
      end
    endcase
    if (!dual) begin
      solve_req.groups = 2'b01;
      track_req.groups = 2'b01;
    end
    solve_req.recursive = 1'b1;
    solve_req.sigma2 = 32'($urandom_range(3000));
    solve_req.est_ref = lane_idx_t'($urandom_range(LANES - 1));
    for (int unsigned l = 0; l < LANES; l++) begin
      solve_req.skew[l] = skew_t'($urandom_range(2 * 31457) - 31457);
      solve_req.code[l] = trim_code_t'($urandom_range(127));
      solve_req.step[l] = trim_step_t'($urandom_range(4000, 1510));
      track_req.skew[l] = solve_req.skew[l];
      track_req.frac[l] = TRACK_FRAC'($urandom());
    end
    track_req.weight = '{0, 455, -532, -2224, 3559, 4096};
    track_req.filter = '{-300, 1024, 4096};
    // Late and early tracker gains. A mode change comes with a new generation, as in use.
    track_req.shift  = {5'($urandom_range(12, 1)), 5'($urandom_range(12, 1))};
    if (mode != last_mode) begin
      gen = gen + 1'b1;
      model_track_drop(memory);
      @(posedge clk);
      #0.1ns;
    end
    last_mode = mode;
    solve_expected = model_solve(solve_req, msd);
    track_expected = model_track(memory, 1'b1, track_req, msd.msd, power, ring, yring);

    solve_req.start = 1'b1;
    track_req.start = 1'b1;
    @(posedge clk);
    #0.1ns;
    solve_req.start = 1'b0;
    track_req.start = 1'b0;
    for (int unsigned cycle = 1; cycle < TIMEOUT && !(solve_seen && track_seen); cycle++) begin
      if (solve_result.done && !solve_seen) begin
        solve_seen = 1'b1;
        solve_cycles = cycle;
        solve_expected.done = 1'b1;
        if (solve_result != solve_expected)
          fail($sformatf("case %0d: solver result differs", index));
      end
      if (track_result.done && !track_seen) begin
        track_seen = 1'b1;
        track_cycles = cycle;
        track_expected.done = 1'b1;
        if (track_result != track_expected)
          fail($sformatf("case %0d: tracker result differs", index));
      end
      @(posedge clk);
      #0.1ns;
    end
    cases++;
    if (!solve_seen || !track_seen) begin
      fail($sformatf("case %0d: no done", index));
      return;
    end
    if (solve_cycles > worst_solve[dual]) worst_solve[dual] = solve_cycles;
    if (track_cycles > worst_track[dual]) worst_track[dual] = track_cycles;
    if (solve_cycles > SOLVE_DEADLINE) begin
      fail($sformatf(
           "case %0d: solver done after %0d cycles, the schedule allows %0d",
           index,
           solve_cycles,
           SOLVE_DEADLINE
           ));
    end
    if (track_cycles > TRACK_DEADLINE) begin
      fail($sformatf(
           "case %0d: tracker done after %0d cycles, the schedule allows %0d",
           index,
           track_cycles,
           TRACK_DEADLINE
           ));
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    solve_req = '0;
    track_req = '0;
    msd = '0;
    power = '0;
    gen = '0;
    model_track_drop(memory);
    last_mode = MODE_SINGLE;
    rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    #0.1ns;
    rst_ni = 1'b1;
    repeat (2) @(posedge clk);
    #0.1ns;

    for (int unsigned i = 0; i < CASES; i++) begin
      run_case(i);
      repeat ($urandom_range(3)) @(posedge clk);
      #0.1ns;
    end

    $display("tic_solve_track_tb (M = %0d): %0d windows, %0d divisions, %0d errors", LANES, cases,
             divisions, errors);
    $display(
        "  worst cycles from start to done, sharing the divider (schedule: solver %0d, tracker %0d)",
        SOLVE_DEADLINE, TRACK_DEADLINE);
    $display("    K = %0d: solver %0d, tracker %0d", LANES, worst_solve[0], worst_track[0]);
    $display("    2 x K = %0d: solver %0d, tracker %0d", LANES / 2, worst_solve[1], worst_track[1]);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
