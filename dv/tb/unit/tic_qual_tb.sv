module tic_qual_tb;
  import tic_pkg::*;

  localparam int unsigned DECIDE_CYCLE = CAL_DECIDE - CAL_SUMS - 1;  // done cycle to decide cycle
  // window_i.restart is high in the cycle after edge R + 16 for a restart slot R, and the restart
  // clear of the counts acts at edge R + LATENCY + EST_DELAY, where the estimators take slot R and
  // after the decision of a window that ends on slot R - 1.
  localparam int unsigned RESTART_SEEN_EDGE = 17;
  localparam int unsigned RESTART_CLEAR_EDGE = LATENCY + EST_DELAY;
  localparam int unsigned RESTART_CLEAR_CYCLES = RESTART_CLEAR_EDGE - RESTART_SEEN_EDGE;
  localparam int unsigned BIG_W = 200;

  typedef logic signed [BIG_W-1:0] big_t;
  typedef logic [QUAL_CHECKS-1:0] checks_t;

  typedef enum int {
    SRC_SILENCE,
    SRC_TONE,
    SRC_WHITE,
    SRC_BAND,
    SRC_CONST
  } source_e;

  typedef struct {
    source_e kind;
    real     freq;     // cycles per sample
    real     amp;
    real     phase;
    real     dc_step;  // channel c gets a mean of dc_step (c - K/2)
    int      clips;    // clipped slots of the window
  } source_t;

  // Expected decision of one window
  typedef struct {
    logic [GROUPS-1:0]           pass;
    checks_t [GROUPS-1:0]        fails;
    logic [LANES-1:0][VAR_W-1:0] variance;
    // exact boundaries of each check for group 0
    big_t                        sc1,      sc2, sp, clips, sv, group_var, spread_num;
  } expect_t;

  logic clk;
  logic rst_n;
  window_t window;
  window_sums_t sums;
  qual_decision_t decision;
  qual_status_t status;

  mode_e mode_list[2] = '{MODE_SINGLE, MODE_DUAL};
  int errors = 0;
  int checks_run = 0;
  int windows_run = 0;
  int losses_expected = 0;
  int unsigned seed_state;

  // status model
  count_t [GROUPS-1:0] model_count;
  logic [GROUPS-1:0] model_since;
  checks_t [GROUPS-1:0] model_reasons;
  logic [GROUPS-1:0] model_qualified;
  logic [LANES-1:0][VAR_W-1:0] model_variance;
  longint edge_count = 0;
  longint clear_due[$];  // edges of pending restart clears
  int clears_seen = 0;
  longint last_clear_edge = 0;
  longint decision_edge = 0;

  tic_qual dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .window_i  (window),
      .sums_i    (sums),
      .decision_o(decision),
      .status_o  (status)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // RESTART CLEAR MODEL
  // The driver updates the model for a decision before the edge that ends its cycle, so a clear due
  // on that edge acts after the decision.
  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      clear_due.delete();
    end else begin
      if (window.restart) clear_due.push_back(edge_count + RESTART_CLEAR_CYCLES);
      while (clear_due.size() > 0 && clear_due[0] == edge_count) begin
        void'(clear_due.pop_front());
        model_count = '0;
        model_since = '0;
        clears_seen++;
        last_clear_edge = edge_count;
      end
    end
  end

  // HELPERS
  function automatic int group_size(input mode_e mode);
    return mode == MODE_DUAL ? LANES / 2 : LANES;
  endfunction

  function automatic int log2i(input int value);
    int result = 0;
    while ((1 << (result + 1)) <= value) result++;
    return result;
  endfunction

  function automatic big_t babs(input big_t value);
    return value < 0 ? -value : value;
  endfunction

  // smallest x with x * den >= num, num >= 0, den > 0
  function automatic big_t ceil_div(input big_t num, input big_t den);
    return (num + den - 1) / den;
  endfunction

  function automatic real uniform();
    return (real'($urandom) + 1.0) / 4294967297.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * 3.141592653589793 * uniform());
  endfunction

  function automatic int to_sample(input real value);
    if (value > 32767.0) return 32767;
    if (value < -32768.0) return -32768;
    return int'(value);
  endfunction

  function automatic cal_cfg_t default_cfg(input int w);
    cal_cfg_t cfg;
    cfg             = '0;
    cfg.window_log2 = 5'(w);
    cfg.bw_lo       = 16'd131;
    cfg.bw_hi       = 16'd32768;
    cfg.lag         = 16'd6144;
    cfg.power       = 32'd1024;
    cfg.clip        = 16'd16;
    cfg.var_min     = 16'd32768;
    cfg.spread      = 16'd16384;
    return cfg;
  endfunction

  function automatic cal_cfg_t loose_cfg(input int w);
    cal_cfg_t cfg;
    cfg             = '0;
    cfg.window_log2 = 5'(w);
    cfg.bw_lo       = 16'd0;
    cfg.bw_hi       = 16'hffff;
    cfg.lag         = 16'd0;
    cfg.power       = 32'd0;
    cfg.clip        = 16'hffff;
    cfg.var_min     = 16'd0;
    cfg.spread      = 16'hffff;
    return cfg;
  endfunction

  // MODEL OF THE CHECKS
  function automatic expect_t model(input window_sums_t s, input cal_cfg_t cfg, input mode_e mode);
    expect_t result;
    int      k_size;
    int      kappa;
    int      w;
    big_t    window_size;
    big_t    s1          [LANES];
    big_t    v           [LANES];
    w            = int'(cfg.window_log2);
    k_size       = group_size(mode);
    kappa        = log2i(k_size);
    window_size  = big_t'(1) << w;
    result.pass  = '0;
    result.fails = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      big_t s2;
      s1[lane]              = big_t'($signed(s.sum_z[lane]));
      s2                    = big_t'(s.sum_zz[lane]);
      v[lane]               = (window_size * s2 - s1[lane] * s1[lane]) >>> (2 * w);
      result.variance[lane] = VAR_W'(v[lane]);
    end
    for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
      big_t sc1, sc2, sp, clips, total, sv, g;
      checks_t ok;
      logic    spread_ok;
      big_t    spread_num;
      sc1   = big_t'(s.group[group].sum_c1);
      sc2   = big_t'(s.group[group].sum_c2);
      sp    = big_t'(s.group[group].sum_p);
      clips = big_t'(s.group[group].clips);
      total = 0;
      sv    = 0;
      for (int c = 0; c < k_size; c++) begin
        total += s1[group*k_size+c];
        sv += v[group*k_size+c];
      end
      g = (big_t'(k_size) * window_size * sp - total * total) >>> (2 * w + 2 * kappa);
      spread_ok = 1'b1;
      spread_num = 0;
      for (int c = 0; c < k_size; c++) begin
        big_t dev;
        dev = babs(big_t'(k_size) * v[group*k_size+c] - sv);
        if (dev * 65536 > big_t'(cfg.spread) * sv) spread_ok = 1'b0;
        if (dev > spread_num) spread_num = dev;
      end
      ok[0] = sc1 * 16384 >= sp * big_t'(cfg.bw_lo);
      ok[1] = sc1 * 16384 <= sp * big_t'(cfg.bw_hi);
      ok[2] = sc2 * 4096 > sc1 * big_t'(cfg.lag);
      ok[3] = sp >= big_t'(cfg.power) * (big_t'(1) << (w + kappa));
      ok[4] = clips < big_t'(cfg.clip);
      ok[5] = sv * 65536 > big_t'(cfg.var_min) * big_t'(k_size) * g;
      ok[6] = spread_ok;
      result.pass[group] = &ok;
      result.fails[group] = ~ok;
      if (group == 0) begin
        result.sc1        = sc1;
        result.sc2        = sc2;
        result.sp         = sp;
        result.clips      = clips;
        result.sv         = sv;
        result.group_var  = g;
        result.spread_num = spread_num;
      end
    end
    return result;
  endfunction

  // WINDOW SUMS FROM SAMPLES
  // Sums of one group of samples in time order t = K n + c, with the wrap pairs reaching into slot n-1.
  localparam int TAPS = 31;

  function automatic void add_group(inout window_sums_t s, input int group, input mode_e mode,
                                    input int w, input source_t src);
    int    k_size = group_size(mode);
    longint prev[];
    longint cur[];
    real   fir[TAPS];
    real   history[TAPS];
    int    head = 0;
    longint sc1 = 0, sc2 = 0, sp = 0;
    prev = new[k_size];
    cur  = new[k_size];
    for (int tap = 0; tap < TAPS; tap++) begin
      real x, window_gain;
      x = real'(tap - TAPS / 2);
      window_gain = 0.54 - 0.46 * $cos(2.0 * 3.141592653589793 * tap / (TAPS - 1));
      fir[tap] = (x == 0.0 ? 0.4 :
                  $sin(2.0 * 3.141592653589793 * 0.2 * x) / (3.141592653589793 * x)) * window_gain;
      history[tap] = 0.0;
    end
    for (int n = -1; n < (1 << w); n++) begin
      for (int c = 0; c < k_size; c++) begin
        real value;
        longint t = longint'(k_size) * longint'(n) + longint'(c);
        unique case (src.kind)
          SRC_SILENCE: value = 0.0;
          SRC_CONST: value = src.amp;
          SRC_TONE: value = src.amp * $sin(2.0 * 3.141592653589793 * src.freq * t + src.phase);
          SRC_WHITE: value = src.amp * gaussian();
          default: begin
            history[head] = gaussian();
            value = 0.0;
            for (int tap = 0; tap < TAPS; tap++) begin
              value += fir[tap] * history[(head+TAPS-tap)%TAPS];
            end
            head  = (head + 1) % TAPS;
            value = value * src.amp;
          end
        endcase
        cur[c] = longint'(to_sample(value + src.dc_step * (c - k_size / 2.0)));
      end
      if (n >= 0) begin
        for (int c = 0; c < k_size; c++) begin
          int lane = group * k_size + c;
          longint d1, d2;
          s.sum_z[lane] = s.sum_z[lane] + LANE_SUM_W'(cur[c]);
          s.sum_zz[lane] = s.sum_zz[lane] + LANE_SQ_SUM_W'(cur[c] * cur[c]);
          d1 = c >= 1 ? cur[c] - cur[c-1] : cur[c] - prev[c-1+k_size];
          d2 = c >= 2 ? cur[c] - cur[c-2] : cur[c] - prev[c-2+k_size];
          sc1 += d1 * d1;
          sc2 += d2 * d2;
          sp += cur[c] * cur[c];
        end
      end
      for (int c = 0; c < k_size; c++) prev[c] = cur[c];
    end
    s.group[group].sum_c1 = WSUM_W'(sc1);
    s.group[group].sum_c2 = WSUM_W'(sc2);
    s.group[group].sum_p  = WSUM_W'(sp);
    s.group[group].clips  = count_t'(src.clips);
  endfunction

  function automatic window_sums_t make_sums(input mode_e mode, input int w, input source_t first,
                                             input source_t second);
    window_sums_t s;
    s = '0;
    add_group(s, 0, mode, w, first);
    if (mode == MODE_DUAL) begin
      add_group(s, 1, mode, w, second);
    end else begin
      // group 1 is not decided in single mode, so its sums are noise
      s.group[1].sum_c1 = WSUM_W'({$urandom, $urandom});
      s.group[1].sum_c2 = WSUM_W'({$urandom, $urandom});
      s.group[1].sum_p  = WSUM_W'({$urandom, $urandom});
      s.group[1].clips  = count_t'($urandom);
    end
    return s;
  endfunction

  // Noise windows at small W fail the spread check now and then, so draw until the model passes
  // every group that the mode decides.
  function automatic window_sums_t passing_sums(input mode_e mode, input int w,
                                                input source_t first, input source_t second,
                                                input cal_cfg_t cfg);
    window_sums_t s;
    for (int attempt = 0; attempt < 50; attempt++) begin
      s = make_sums(mode, w, first, second);
      if (model(s, cfg, mode).pass == (mode == MODE_DUAL ? 2'b11 : 2'b01)) break;
    end
    return s;
  endfunction

  // Consistent random sums without samples: S2 >= S1^2 / W, SP the sum of S2, any C sums.
  function automatic window_sums_t random_sums(input mode_e mode, input int w, input int style);
    window_sums_t s;
    int           k_size = group_size(mode);
    big_t         window_size = big_t'(1) << w;
    s = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      big_t s1, s2, floor_s2, span;
      unique case (style)
        0: s1 = big_t'($signed(32'($urandom))) % (window_size * 32768);
        1: s1 = -window_size * 32768;  // every sample at -32768
        2: s1 = window_size * 32767;
        default: s1 = (big_t'($signed(32'($urandom))) >>> ($urandom % 31)) % (window_size * 32768);
      endcase
      floor_s2 = ceil_div(s1 * s1, window_size);
      span = window_size * (big_t'(1) << 30) - floor_s2;
      unique case (style)
        1: s2 = window_size << 30;
        2: s2 = window_size * 32767 * 32767;
        default:
        s2 = floor_s2 + (big_t'({$urandom, $urandom, $urandom}) % (span + 1)) / big_t'(1 << ($urandom % 20));
      endcase
      s.sum_z[lane]  = LANE_SUM_W'(s1);
      s.sum_zz[lane] = LANE_SQ_SUM_W'(s2);
    end
    for (int group = 0; group < GROUPS; group++) begin
      big_t sp = 0;
      int   lanes_from = mode == MODE_DUAL ? group * k_size : 0;
      for (int c = 0; c < k_size; c++) sp += big_t'(s.sum_zz[lanes_from+c]);
      s.group[group].sum_p  = WSUM_W'(sp);
      s.group[group].sum_c1 = WSUM_W'(big_t'({$urandom, $urandom}) % (sp * 4 + 1));
      s.group[group].sum_c2 = WSUM_W'(big_t'({$urandom, $urandom}) % (sp * 4 + 1));
      s.group[group].clips  = count_t'($urandom % 40);
    end
    return s;
  endfunction

  // DRIVER
  function automatic cal_cfg_t noise_cfg();
    cal_cfg_t cfg;
    for (int index = 0; index < $bits(cal_cfg_t); index++) cfg[index] = 1'($urandom);
    return cfg;
  endfunction

  // Pulse a restart and wait until its clear has acted.
  task automatic pulse_restart();
    window.restart = 1'b1;
    @(negedge clk);
    window.restart = 1'b0;
    settle();
  endtask

  task automatic settle();
    repeat (RESTART_CLEAR_CYCLES + 1) @(negedge clk);
    check(clear_due.size() == 0, "restart clear still pending");
    check(status.count === model_count, $sformatf(
          "count %0d %0d after the restart clears, expected %0d %0d",
          status.count[1],
          status.count[0],
          model_count[1],
          model_count[0]
          ));
  endtask

  task automatic check(input logic condition, input string what);
    checks_run++;
    if (!condition) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // One window: done in the first cycle, decision DECIDE_CYCLE cycles later, status one cycle after.
  // restart_at >= 0 pulses window_i.restart that many cycles after done, for a restart slot after the
  // window's last slot.
  task automatic run_window(input window_sums_t s, input cal_cfg_t cfg, input mode_e mode,
                            input int restart_at, output expect_t expected);
    expect_t ex;
    int      decided_groups = mode == MODE_DUAL ? 2 : 1;
    ex          = model(s, cfg, mode);
    expected    = ex;
    window.done = 1'b1;
    window.cfg  = cfg;
    window.mode = mode;
    sums        = s;
    for (int cycle = 0; cycle <= DECIDE_CYCLE + 1; cycle++) begin
      logic restart_now;
      restart_now    = cycle == restart_at;
      window.restart = restart_now;
      #0.1;
      if (cycle == DECIDE_CYCLE) begin
        logic [GROUPS-1:0] loss;
        loss = '0;
        for (int group = 0; group < decided_groups; group++) begin
          loss[group] = !ex.pass[group] && model_since[group];
        end
        check(decision.decide === 1'b1, "decide not high in the decision cycle");
        check(decision.pass === ex.pass, $sformatf(
              "pass %b, expected %b (fails %b %b)", decision.pass, ex.pass, ex.fails[1], ex.fails[0]
              ));
        check(status.loss === loss, $sformatf("loss %b, expected %b", status.loss, loss));
        if (loss != '0) losses_expected++;
      end else if (cycle > 0) begin
        check(decision.decide === 1'b0, $sformatf("decide high %0d cycles after done", cycle));
        check(status.loss === '0, "loss outside the decision cycle");
      end
      if (cycle == DECIDE_CYCLE + 1) begin
        check(status.reasons === model_reasons, $sformatf(
              "reasons %b %b, expected %b %b",
              status.reasons[1],
              status.reasons[0],
              model_reasons[1],
              model_reasons[0]
              ));
        check(status.qualified === model_qualified, "qualified");
        check(status.count === model_count, $sformatf(
              "count %0d %0d, expected %0d %0d",
              status.count[1],
              status.count[0],
              model_count[1],
              model_count[0]
              ));
        check(status.variance === model_variance, "variance of the last decided window");
      end
      // state after the edge that ends this cycle, a restart clear due on it afterwards
      if (cycle == DECIDE_CYCLE) begin
        decision_edge = edge_count + 1;
        for (int group = 0; group < decided_groups; group++) begin
          model_reasons[group]   = ex.fails[group];
          model_qualified[group] = ex.pass[group];
          model_since[group]     = ex.pass[group];
          if (ex.pass[group] && model_count[group] != '1) model_count[group]++;
        end
        model_variance = ex.variance;
      end
      @(negedge clk);
      if (cycle == 0) begin
        // later cycles must use the values captured at done
        window.done = 1'b0;
        window.cfg  = noise_cfg();
        window.mode = mode_e'(~mode);
      end
    end
    window.restart = 1'b0;
    windows_run++;
  endtask

  task automatic reset_all();
    rst_n           = 1'b0;
    window          = '0;
    sums            = '0;
    model_count     = '0;
    model_since     = '0;
    model_reasons   = '0;
    model_qualified = '0;
    model_variance  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // SCENARIOS
  function automatic source_t source(input source_e kind, input real freq, input real amp,
                                     input int clips = 0);
    source_t src;
    src.kind = kind;
    src.freq = freq;
    src.amp = amp;
    src.phase = 0.7;
    src.dc_step = 0.0;
    src.clips = clips;
    return src;
  endfunction

  // A named input with default thresholds, expecting the given reason bit among the failures
  // (or a pass when expect_bit < 0).
  task automatic scenario(input string name, input mode_e mode, input int w, input source_t first,
                          input source_t second, input int expect_bit);
    expect_t ex;
    window_sums_t s;
    s = make_sums(mode, w, first, second);
    run_window(s, default_cfg(w), mode, -1, ex);
    if (expect_bit < 0) begin
      check(ex.pass[0], {name, ": model expected a pass"});
    end else begin
      check(ex.fails[0][expect_bit], $sformatf(
            "%s: model expected check %0d to fail, fails %b", name, expect_bit, ex.fails[0]));
    end
    $display("scenario %-28s %s w=%0d: pass %b fails %b %b", name, mode.name(), w, ex.pass,
             ex.fails[1], ex.fails[0]);
  endtask

  task automatic natural_scenarios();
    foreach (mode_list[i]) begin
      mode_e mode = mode_list[i];
      int    k_size = group_size(mode);
      real   fs_k = 1.0 / k_size;
      scenario("band-limited noise", mode, 12, source(SRC_BAND, 0.0, 2.2 * 3000.0), source(
               SRC_TONE, 0.1, 9000.0), -1);
      scenario("tone 0.1 fs", mode, 10, source(SRC_TONE, 0.1, 9000.0), source(SRC_BAND, 0.0, 6000.0
               ), -1);
      scenario("tone at fs/K", mode, 9, source(SRC_TONE, fs_k, 9000.0), source(SRC_BAND, 0.0, 6000.0
               ), 5);
      scenario("tone at 2 fs/K", mode, 8, source(SRC_TONE, 2.0 * fs_k, 9000.0), source(
               SRC_WHITE, 0.0, 3000.0), 5);
      scenario("tone at fs/(2K)", mode, 9, source(SRC_TONE, fs_k / 2.0, 9000.0), source(
               SRC_TONE, 0.11, 9000.0), 6);
      scenario("tone at 3 fs/(2K)", mode, 9, source(SRC_TONE, 1.5 * fs_k, 9000.0), source(
               SRC_BAND, 0.0, 6000.0), 6);
      scenario("white noise", mode, 10, source(SRC_WHITE, 0.0, 3000.0), source(
               SRC_TONE, fs_k, 9000.0), 2);
      scenario("silence", mode, 8, source(SRC_SILENCE, 0.0, 0.0), source(SRC_TONE, 0.2, 30000.0),
               3);
      scenario("small noise below floor", mode, 8, source(SRC_BAND, 0.0, 40.0), source(
               SRC_BAND, 0.0, 6000.0), 3);
      scenario("clipping", mode, 10, source(SRC_BAND, 0.0, 6000.0, 16), source(
               SRC_BAND, 0.0, 6000.0, 15), 4);
      scenario("constant", mode, 8, source(SRC_CONST, 0.0, -12000.0), source(SRC_SILENCE, 0.0, 0.0),
               5);
    end
  endtask

  // Every check alone at its exact boundary: loose thresholds except one, set on each side.
  task automatic boundary_scenarios();
    foreach (mode_list[i]) begin
      mode_e        mode = mode_list[i];
      int           w = 10;
      int           k_size = group_size(mode);
      int           kappa = log2i(k_size);
      window_sums_t s;
      expect_t base, ex;
      source_t first = source(SRC_BAND, 0.0, 5000.0, 3);
      first.dc_step = 600.0 * 8 / k_size;
      s = make_sums(mode, w, first, source(SRC_BAND, 0.0, 4000.0, 2));
      base = model(s, loose_cfg(w), mode);
      check(base.pass[0], "boundary base window must pass with loose thresholds");
      for (int bit_index = 0; bit_index < QUAL_CHECKS; bit_index++) begin
        big_t pass_value, fail_value;
        unique case (bit_index)
          0: begin
            pass_value = base.sc1 * 16384 / base.sp;
            fail_value = pass_value + 1;
          end
          1: begin
            pass_value = ceil_div(base.sc1 * 16384, base.sp);
            fail_value = pass_value - 1;
          end
          2: begin
            fail_value = ceil_div(base.sc2 * 4096, base.sc1);
            pass_value = fail_value - 1;
          end
          3: begin
            pass_value = base.sp >> (w + kappa);
            fail_value = pass_value + 1;
          end
          4: begin
            pass_value = base.clips + 1;
            fail_value = base.clips;
          end
          5: begin
            fail_value = ceil_div(base.sv * 65536, big_t'(k_size) * base.group_var);
            pass_value = fail_value - 1;
          end
          default: begin
            pass_value = ceil_div(base.spread_num * 65536, base.sv);
            fail_value = pass_value - 1;
          end
        endcase
        for (int side = 0; side < 2; side++) begin
          cal_cfg_t cfg = loose_cfg(w);
          big_t value = side == 0 ? pass_value : fail_value;
          big_t limit = bit_index == 3 ? big_t'(32'hffff_ffff) : big_t'(16'hffff);
          if (value < 0 || value > limit) begin
            $display("boundary check %0d side %0d out of register range, skipped", bit_index, side);
            continue;
          end
          unique case (bit_index)
            0: cfg.bw_lo = 16'(value);
            1: cfg.bw_hi = 16'(value);
            2: cfg.lag = 16'(value);
            3: cfg.power = 32'(value);
            4: cfg.clip = 16'(value);
            5: cfg.var_min = 16'(value);
            default: cfg.spread = 16'(value);
          endcase
          run_window(s, cfg, mode, -1, ex);
          check(ex.fails[0] == (side == 0 ? '0 : checks_t'(1 << bit_index)), $sformatf(
                "boundary check %0d side %0d: model fails %b", bit_index, side, ex.fails[0]));
        end
      end
      $display("boundaries %s: every check passed at and failed beyond its threshold", mode.name());
    end
  endtask

  task automatic random_windows(input int count);
    for (int index = 0; index < count; index++) begin
      mode_e    mode = mode_e'($urandom % 2);
      int       w = WINDOW_LOG2_MIN + $urandom % (WINDOW_LOG2_MAX - WINDOW_LOG2_MIN + 1);
      cal_cfg_t cfg = default_cfg(w);
      expect_t  ex;
      int       restart_at;
      if ($urandom % 2 == 1) begin
        cfg.bw_lo   = 16'($urandom);
        cfg.bw_hi   = 16'($urandom);
        cfg.lag     = 16'($urandom);
        cfg.power   = $urandom >> ($urandom % 32);
        cfg.clip    = 16'($urandom % 48);
        cfg.var_min = 16'($urandom);
        cfg.spread  = 16'($urandom);
      end
      restart_at = $urandom % 8 == 0 ? int'($urandom % (DECIDE_CYCLE + 2)) : -1;
      run_window(random_sums(mode, w, $urandom % 4), cfg, mode, restart_at, ex);
    end
    settle();
    $display("random windows: %0d done", count);
  endtask

  // Loss and count across restarts. A restart clear acts after the decision of every window that
  // ended before the restart slot, even when the pulse comes before that decision.
  task automatic status_sequence();
    window_sums_t good, bad;
    expect_t  ex;
    cal_cfg_t cfg = default_cfg(9);
    int       losses_before = losses_expected;
    int       clears_before;
    // pulse whose clear falls on the decision edge of the next window
    int       with_decision = 2 * DECIDE_CYCLE + 2 - RESTART_CLEAR_CYCLES;
    good = passing_sums(MODE_DUAL, 9, source(SRC_BAND, 0.0, 6000.0), source(SRC_TONE, 0.1, 8000.0),
                        cfg);
    bad = make_sums(MODE_DUAL, 9, source(SRC_SILENCE, 0.0, 0.0), source(SRC_TONE, 0.1, 8000.0));
    check(model(good, cfg, MODE_DUAL).pass == 2'b11, "sequence: good window must pass");
    check(model(bad, cfg, MODE_DUAL).pass == 2'b10, "sequence: bad window must fail group 0");
    pulse_restart();
    clears_before = clears_seen;
    run_window(bad, cfg, MODE_DUAL, -1, ex);  // no loss, nothing passed since the restart
    run_window(good, cfg, MODE_DUAL, -1, ex);
    run_window(bad, cfg, MODE_DUAL, -1, ex);  // loss on group 0
    run_window(bad, cfg, MODE_DUAL, -1, ex);  // no second loss
    run_window(good, cfg, MODE_DUAL, -1, ex);
    run_window(bad, cfg, MODE_DUAL, 3, ex);  // pulse before the decision: loss, count kept
    run_window(bad, cfg, MODE_DUAL, -1, ex);  // cleared before this decision: no loss
    check(status.count[0] === '0, "count of group 0 cleared by the restart");
    run_window(good, cfg, MODE_DUAL, -1, ex);
    run_window(good, cfg, MODE_DUAL, with_decision, ex);  // counts two
    run_window(bad, cfg, MODE_DUAL, -1, ex);  // clear with this decision: loss, then count zero
    check(last_clear_edge == decision_edge, "sequence: clear not on the decision edge");
    run_window(bad, cfg, MODE_DUAL, -1, ex);  // no loss
    run_window(good, cfg, MODE_DUAL, DECIDE_CYCLE, ex);  // pulse with the decision: counts one
    run_window(good, cfg, MODE_DUAL, -1, ex);  // counts two, the clear still pending
    run_window(bad, cfg, MODE_DUAL, -1, ex);  // cleared first: no loss
    settle();
    check(clears_seen - clears_before == 3, "status sequence: three restart clears expected");
    good = passing_sums(MODE_SINGLE, 9, source(SRC_BAND, 0.0, 6000.0),
                        source(SRC_SILENCE, 0.0, 0.0), cfg);
    bad = make_sums(MODE_SINGLE, 9, source(SRC_SILENCE, 0.0, 0.0), source(SRC_SILENCE, 0.0, 0.0));
    run_window(good, cfg, MODE_SINGLE, -1, ex);  // group 1 keeps its status in single mode
    run_window(bad, cfg, MODE_SINGLE, -1, ex);  // loss on group 0 only
    check(losses_expected - losses_before == 4, "status sequence: four losses expected");
    $display("status sequence done");
  endtask

  // Reset while a decision is in flight: no decide, status back to reset values.
  task automatic reset_in_flight();
    window_sums_t s;
    expect_t      ex;
    s = make_sums(MODE_SINGLE, 8, source(SRC_BAND, 0.0, 6000.0), source(SRC_BAND, 0.0, 6000.0));
    run_window(s, default_cfg(8), MODE_SINGLE, -1, ex);
    window.done = 1'b1;
    window.cfg  = default_cfg(8);
    window.mode = MODE_SINGLE;
    @(negedge clk);
    window.done = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check(decision === '0 && status === '0, "outputs at reset values during reset");
    rst_n           = 1'b1;
    model_count     = '0;
    model_since     = '0;
    model_reasons   = '0;
    model_qualified = '0;
    model_variance  = '0;
    repeat (DECIDE_CYCLE + 4) begin
      @(negedge clk);
      check(decision.decide === 1'b0, "no decision after a reset in flight");
    end
    check(status === '0, "status at reset values");
    run_window(s, default_cfg(8), MODE_SINGLE, -1, ex);
    $display("reset in flight done");
  endtask

  // The count saturates at 65535 and holds.
  task automatic count_saturation();
    window_sums_t s;
    cal_cfg_t     cfg = default_cfg(8);
    expect_t      ex;
    s = passing_sums(MODE_SINGLE, 8, source(SRC_BAND, 0.0, 6000.0), source(SRC_BAND, 0.0, 6000.0),
                     cfg);
    ex = model(s, cfg, MODE_SINGLE);
    check(ex.pass[0], "saturation window must pass");
    pulse_restart();
    sums = s;
    window.cfg = cfg;
    window.mode = MODE_SINGLE;
    for (int index = 0; index < 65540; index++) begin
      window.done = 1'b1;
      @(negedge clk);
      window.done = 1'b0;
      repeat (DECIDE_CYCLE + 1) @(negedge clk);
    end
    check(status.count[0] === 16'hffff, $sformatf("count saturated, got %0d", status.count[0]));
    model_count[0] = 16'hffff;
    model_since[0] = 1'b1;
    model_reasons[0] = '0;
    model_qualified[0] = 1'b1;
    model_variance = ex.variance;
    run_window(s, cfg, MODE_SINGLE, -1, ex);
    $display("count saturation done");
  endtask

  initial begin
    int random_count;
    if (!$value$plusargs("seed=%d", seed_state)) seed_state = 1;
    if (!$value$plusargs("random=%d", random_count)) random_count = 300;
    void'($urandom(seed_state));
    reset_all();
    natural_scenarios();
    boundary_scenarios();
    random_windows(random_count);
    status_sequence();
    reset_in_flight();
    if (!$test$plusargs("quick")) count_saturation();
    $display("tic_qual_tb LANES=%0d: %0d windows, %0d checks, %0d errors", LANES, windows_run,
             checks_run, errors);
    if (errors != 0) $fatal(1, "tic_qual_tb FAILED");
    $display("tic_qual_tb PASSED");
    $finish;
  end

endmodule
