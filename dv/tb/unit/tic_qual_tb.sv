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
  localparam real PI = 3.141592653589793;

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
    big_t                        sc1,                  sc2, sp, clips, sv, group_var;
    // both sides of check 6 per group, SD x 2^33 and K G'
    big_t                        spread_dev[GROUPS];
    big_t                        spread_scale[GROUPS];
    int                          shift[GROUPS];
  } expect_t;

  typedef struct {
    window_sums_t sums;
    cal_cfg_t     cfg;
    mode_e        mode;
  } stored_window_t;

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
  stored_window_t spread_windows[$];  // replayed back to back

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

  function automatic int bitlen(input big_t value);
    int length = 0;
    while (length < BIG_W - 1 && (value >>> length) > 0) length++;
    return length;
  endfunction

  function automatic big_t isqrt(input big_t value);
    big_t root = 0;
    for (int bit_index = BIG_W / 2 - 2; bit_index >= 0; bit_index--) begin
      big_t trial = root | (big_t'(1) << bit_index);
      if (trial * trial <= value) root = trial;
    end
    return root;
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
    for (int group = 0; group < GROUPS; group++) begin
      result.spread_dev[group]   = 0;
      result.spread_scale[group] = 0;
      result.shift[group]        = 0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      big_t s2;
      s1[lane]              = big_t'($signed(s.sum_z[lane]));
      s2                    = big_t'(s.sum_zz[lane]);
      v[lane]               = (window_size * s2 - s1[lane] * s1[lane]) >>> (2 * w);
      result.variance[lane] = VAR_W'(v[lane]);
    end
    for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
      big_t sc1, sc2, sp, clips, total, sv, g;
      big_t sv_shifted, squares, bound;
      int      shift;
      checks_t ok;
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

      // variance spread on V >> t
      shift = bitlen(sp) - w - 16;
      if (shift < 0) shift = 0;
      sv_shifted = 0;
      squares = 0;
      for (int c = 0; c < k_size; c++) begin
        big_t scaled = v[group*k_size+c] >>> shift;
        sv_shifted += scaled;
        squares += scaled * scaled;
      end
      result.shift[group] = shift;
      result.spread_dev[group] = (big_t'(k_size) * squares - sv_shifted * sv_shifted) <<< 33;
      result.spread_scale[group] = big_t'(k_size) * (g >>> shift);
      bound = big_t'(cfg.spread) * result.spread_scale[group];

      ok[0] = sc1 * 16384 >= sp * big_t'(cfg.bw_lo);
      ok[1] = sc1 * 16384 <= sp * big_t'(cfg.bw_hi);
      ok[2] = sc2 * 4096 > sc1 * big_t'(cfg.lag);
      ok[3] = sp >= big_t'(cfg.power) * (big_t'(1) << (w + kappa));
      ok[4] = clips < big_t'(cfg.clip);
      ok[5] = sv * 65536 > big_t'(cfg.var_min) * big_t'(k_size) * g;
      ok[6] = result.spread_dev[group] <= bound * bound;
      result.pass[group] = &ok;
      result.fails[group] = ~ok;
      if (group == 0) begin
        result.sc1       = sc1;
        result.sc2       = sc2;
        result.sp        = sp;
        result.clips     = clips;
        result.sv        = sv;
        result.group_var = g;
      end
    end
    return result;
  endfunction

  // Smallest QUAL_SPREAD with SD x 2^33 <= (QUAL_SPREAD K G')^2 for a group, -1 when none passes.
  // It takes the integer square root, so it does not share the comparison of the model.
  function automatic big_t spread_bound(input expect_t ex, input int group);
    big_t root;
    if (ex.spread_dev[group] == 0) return 0;
    if (ex.spread_scale[group] <= 0) return -1;
    root = isqrt(ex.spread_dev[group]);
    if (root * root < ex.spread_dev[group]) root++;
    return ceil_div(root, ex.spread_scale[group]);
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

  // SPREAD WINDOWS WITHOUT SAMPLES
  function automatic window_sums_t blank_sums(input mode_e mode);
    window_sums_t s;
    s = '0;
    if (mode == MODE_SINGLE) begin
      s.group[1].sum_c1 = WSUM_W'({$urandom, $urandom});
      s.group[1].sum_c2 = WSUM_W'({$urandom, $urandom});
      s.group[1].sum_p  = WSUM_W'({$urandom, $urandom});
      s.group[1].clips  = count_t'($urandom);
    end
    return s;
  endfunction

  // Sums of one group with exact channel variances and channel sums S1(c). A power target replaces
  // the channel sums with a common one and adds remainders below W to S2(c), which reaches the target
  // exactly and leaves every V(c) as given. C sums and clips pass the default thresholds.
  function automatic void build_group(inout window_sums_t s, input int group, input mode_e mode,
                                      input int w, input big_t variance[LANES],
                                      input big_t channel_sum[LANES], input big_t target_power);
    int k_size = group_size(mode);
    big_t window_size = big_t'(1) << w;
    big_t mean_sum[LANES];
    big_t square_sum[LANES];
    big_t power = 0;

    for (int c = 0; c < LANES; c++) mean_sum[c] = channel_sum[c];
    if (target_power > 0) begin
      big_t common = 0;
      big_t spare = target_power;
      for (int c = 0; c < k_size; c++) spare -= window_size * variance[c];
      if (spare > 0) common = isqrt(spare * window_size / k_size);
      while (common > 0 && k_size * ceil_div(common * common, window_size) > spare) common--;
      for (int c = 0; c < LANES; c++) mean_sum[c] = common;
    end

    power = 0;
    for (int c = 0; c < k_size; c++) begin
      square_sum[c] = ceil_div(mean_sum[c] * mean_sum[c] + window_size * window_size * variance[c],
                               window_size);
      power += square_sum[c];
    end
    if (target_power > 0) begin
      big_t room = target_power - power;
      check(room >= 0 && room <= big_t'(k_size) * (window_size - 2), $sformatf(
            "constructed group power %0d out of reach by %0d", target_power, room));
      for (int c = 0; c < k_size; c++) begin
        big_t part = room < window_size - 2 ? room : window_size - 2;
        square_sum[c] += part;
        room -= part;
      end
      power = target_power;
    end

    for (int c = 0; c < k_size; c++) begin
      int lane = group * k_size + c;
      check(
          mean_sum[c] >= -(big_t'(1) << 31) && mean_sum[c] < (big_t'(1) << 31) &&
            square_sum[c] < (big_t'(1) << LANE_SQ_SUM_W),
          "constructed channel sums out of range");
      s.sum_z[lane]  = LANE_SUM_W'(mean_sum[c]);
      s.sum_zz[lane] = LANE_SQ_SUM_W'(square_sum[c]);
    end
    s.group[group].sum_p  = WSUM_W'(power);
    s.group[group].sum_c1 = WSUM_W'(power / 2);
    s.group[group].sum_c2 = WSUM_W'(power * 5 / 4);
    s.group[group].clips  = '0;
  endfunction

  // V(c) = m (1 + rho cos(2 pi b c / K + psi))
  function automatic void cosine_pattern(output big_t variance[LANES], input int k_size,
                                         input real mean, input real rho, input int harmonic,
                                         input real psi);
    for (int c = 0; c < LANES; c++) begin
      real value = mean * (1.0 + rho * $cos(2.0 * PI * harmonic * c / k_size + psi));
      variance[c] = value > 0.0 ? big_t'(longint'(value)) : 0;
    end
  endfunction

  // Channel variances m + 3 x 2^j and m + 2^j - 1 in alternate channels, m a multiple of 2^(j+1),
  // on a power of exactly 2^(w+16+j) - 1 (t = j) or 2^(w+16+j) (t = j + 1). A shift one step off
  // either way moves the exact spread bound by a factor of 1.2 to 2 at every K.
  function automatic void shift_edge_group(inout window_sums_t s, input int group,
                                           input mode_e mode, input int w, input int j,
                                           input bit at_edge);
    int k_size = group_size(mode);
    big_t target = (big_t'(1) << (w + 16 + j)) - (at_edge ? 0 : 1);
    big_t variance[LANES];
    big_t zeros[LANES];
    big_t pattern_sum = 0;
    big_t level;
    for (int c = 0; c < LANES; c++) begin
      variance[c] = c % 2 == 1 ? big_t'(3) << j : (big_t'(1) << j) - 1;
      zeros[c] = 0;
      if (c < k_size) pattern_sum += variance[c];
    end
    level = ((((target >> w) - pattern_sum) / k_size) >> (j + 1)) << (j + 1);
    for (int c = 0; c < LANES; c++) variance[c] += level;
    build_group(s, group, mode, w, variance, zeros, target);
  endfunction

  // Variances near a random level from 2^6 to 2^29 with a random scatter, and random channel means
  function automatic window_sums_t random_spread_sums(input mode_e mode, input int w);
    window_sums_t s;
    int           k_size = group_size(mode);
    big_t         window_size = big_t'(1) << w;
    s = blank_sums(mode);
    for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
      big_t variance[LANES];
      big_t channel_sum[LANES];
      real level = 2.0 ** (6.0 + 23.0 * uniform());
      real scatter = $urandom % 2 == 0 ? 0.3 * uniform() : 0.02 * uniform();
      real mean_spread = $urandom % 2 == 0 ? 0.0 : $sqrt(level) * uniform();
      real common_mean = $sqrt(level) * (2.0 * uniform() - 1.0);
      for (int c = 0; c < LANES; c++) begin
        real value = level * (1.0 + scatter * gaussian());
        real mean = common_mean + mean_spread * (2.0 * uniform() - 1.0);
        if (value < 0.0) value = 0.0;
        if (value > 1.0e9) value = 1.0e9;
        if (mean * mean > 1.0e9 - value)
          mean = mean < 0.0 ? -$sqrt(1.0e9 - value) : $sqrt(1.0e9 - value);
        variance[c] = big_t'(longint'(value));
        channel_sum[c] = big_t'(longint'(mean * real'(window_size))) + big_t'($urandom % (1 << w));
      end
      build_group(s, group, mode, w, variance, channel_sum, 0);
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

  function automatic void check(input logic condition, input string what);
    checks_run++;
    if (!condition) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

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
            pass_value = spread_bound(base, 0);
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

  // VARIANCE SPREAD
  task automatic spread_window(input window_sums_t s, input cal_cfg_t cfg, input mode_e mode,
                               output expect_t ex);
    stored_window_t stored;
    run_window(s, cfg, mode, -1, ex);
    stored.sums = s;
    stored.cfg  = cfg;
    stored.mode = mode;
    spread_windows.push_back(stored);
  endtask

  // The window at cfg, then at the exact spread bound of each decided group and one step below it
  task automatic spread_edges(input string name, input window_sums_t s, input cal_cfg_t cfg,
                              input mode_e mode);
    expect_t base, ex;
    base = model(s, cfg, mode);
    spread_window(s, cfg, mode, ex);
    for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
      big_t     bound = spread_bound(base, group);
      cal_cfg_t edge_cfg = cfg;
      $display("spread %-24s %s group %0d w=%0d: t %0d, bound %0d, fails %b", name, mode.name(),
               group, cfg.window_log2, base.shift[group], bound, base.fails[group]);
      if (bound < 0 || bound > 16'hffff) begin
        edge_cfg.spread = 16'hffff;
        spread_window(s, edge_cfg, mode, ex);
        check(ex.fails[group][6], {name, ": model passes check 6 beyond every QUAL_SPREAD"});
        continue;
      end
      for (int side = 0; side < 2; side++) begin
        big_t value = bound - 1 + side;
        if (value < 0) continue;
        edge_cfg.spread = 16'(value);
        spread_window(s, edge_cfg, mode, ex);
        check(ex.fails[group][6] == (side == 0), $sformatf(
              "%s: group %0d at QUAL_SPREAD %0d, model check 6 fails %b",
              name,
              group,
              value,
              ex.fails[group][6]
              ));
      end
    end
  endtask

  function automatic checks_t spread_fail(input logic fails);
    return fails ? checks_t'(1 << 6) : '0;
  endfunction

  // Channel variances m (1 + rho cos(2 pi b c / K + psi)), odd b, rho 1% above or below the
  // QUAL_SPREAD bound, with m at t = 0 or near full scale
  task automatic spread_patterns();
    foreach (mode_list[i]) begin
      mode_e mode = mode_list[i];
      int    k_size = group_size(mode);
      for (int level = 0; level < 2; level++) begin
        for (int side = 0; side < 2; side++) begin
          int                        w = level == 0 ? 8 : 16;
          cal_cfg_t                  cfg = default_cfg(w);
          window_sums_t              s = blank_sums(mode);
          expect_t                   ex;
          big_t                      zeros                   [LANES];
          logic         [GROUPS-1:0] above;
          if (side == 1) cfg.spread = 16'(8000 + $urandom % 55000);
          for (int c = 0; c < LANES; c++) zeros[c] = 0;
          for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
            big_t variance[LANES];
            int harmonic = 2 * int'($urandom % (k_size / 2)) + 1;
            real mean = (level + group) % 2 == 1 ? 5.0e8 : 0.7 * 65536.0 / k_size;
            real rho;
            above[group] = 1'((side + group) % 2);
            rho = real'(cfg.spread) / 65536.0 * (above[group] ? 1.01 : 0.99);
            cosine_pattern(variance, k_size, mean, rho, harmonic, 2.0 * PI * uniform());
            build_group(s, group, mode, w, variance, zeros, 0);
          end
          ex = model(s, cfg, mode);
          for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
            check(ex.fails[group] == spread_fail(above[group]), $sformatf(
                  "cosine pattern group %0d %s the bound: model fails %b",
                  group,
                  above[group] ? "above" : "below",
                  ex.fails[group]
                  ));
          end
          spread_edges("cosine pattern", s, cfg, mode);
        end
      end
    end
  endtask

  // Offset delta (in fs/K) from an odd multiple of fs/(2K) at which
  // rho = abs(sin(2 pi delta W) / (W sin(2 pi delta))) equals the target, in the main lobe
  function automatic real rho_offset(input real rho, input int w);
    real window_size = real'(1 << w);
    real low = 0.0;
    real high = 0.5 / window_size;
    repeat (60) begin
      real middle = (low + high) / 2.0;
      real value = $sin(2.0 * PI * middle * window_size) / (window_size * $sin(2.0 * PI * middle));
      if (value > rho) low = middle;
      else high = middle;
    end
    return (low + high) / 2.0;
  endfunction

  // Tones of amplitude 32000 near an odd multiple of fs/(2K) at W = 2^16, rho 3% either side of 0.25
  task automatic spread_tones();
    foreach (mode_list[i]) begin
      mode_e mode = mode_list[i];
      int    k_size = group_size(mode);
      int    w = 16;
      for (int side = 0; side < 2; side++) begin
        cal_cfg_t                  cfg = default_cfg(w);
        source_t                   src                  [GROUPS];
        logic         [GROUPS-1:0] above;
        window_sums_t              s;
        expect_t                   ex;
        for (int group = 0; group < GROUPS; group++) begin
          int  multiple = 2 * int'($urandom % (k_size / 4)) + 1;
          real delta;
          above[group] = 1'((side + group) % 2);
          delta = rho_offset(0.25 * (above[group] ? 1.03 : 0.97), w);
          if ($urandom % 2 == 0) delta = -delta;
          src[group] = source(SRC_TONE, (multiple / 2.0 + delta) / k_size, 32000.0);
          src[group].phase = 2.0 * PI * uniform();
        end
        s  = make_sums(mode, w, src[0], src[1]);
        ex = model(s, cfg, mode);
        for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
          check(ex.fails[group] == spread_fail(above[group]), $sformatf(
                "tone group %0d %s the band edge: model fails %b",
                group,
                above[group] ? "inside" : "outside",
                ex.fails[group]
                ));
        end
        spread_edges("tone near fs/(2K)", s, cfg, mode);
      end
    end
  endtask

  // SP with bitlen exactly w + 16 + j or one more, j different per group in dual mode
  task automatic shift_edges();
    foreach (mode_list[i]) begin
      mode_e mode = mode_list[i];
      for (int j_case = 0; j_case < 3; j_case++) begin
        for (int side = 0; side < 2; side++) begin
          int           w = (j_case + side) % 2 == 1 ? 16 : 8;
          int           j_max = w == 8 ? 12 : 14;
          int           j                                     [GROUPS];
          bit           at_top                                [GROUPS];
          window_sums_t s = blank_sums(mode);
          expect_t      ex;
          j[0] = j_case < 2 ? j_case : 2 + int'($urandom % (j_max - 1));
          at_top[0] = 1'(side);
          at_top[1] = !at_top[0];
          j[1] = int'($urandom % (j_max + 1));
          while (j[1] + int'(at_top[1]) == j[0] + int'(at_top[0])) begin
            j[1] = int'($urandom % (j_max + 1));
          end
          for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
            shift_edge_group(s, group, mode, w, j[group], at_top[group]);
          end
          ex = model(s, default_cfg(w), mode);
          for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
            int shift = j[group] + int'(at_top[group]);
            int length = bitlen(big_t'(s.group[group].sum_p));
            check(ex.shift[group] == shift && length == w + 16 + shift, $sformatf(
                  "shift edge group %0d: t %0d, expected %0d", group, ex.shift[group], shift));
          end
          spread_edges($sformatf("t edge j=%0d,%0d", j[0], j[1]), s, default_cfg(w), mode);
        end
      end
    end
  endtask

  // One channel without variance, at zero mean in a random channel of group 0 or stuck at a
  // constant in the last channel of the last group
  task automatic dead_channels();
    foreach (mode_list[i]) begin
      mode_e mode = mode_list[i];
      int    k_size = group_size(mode);
      int    groups = mode == MODE_DUAL ? 2 : 1;
      for (int variant = 0; variant < 2; variant++) begin
        int           w = variant == 0 ? 10 : 16;
        big_t         window_size = big_t'(1) << w;
        int           dead_group = variant == 0 ? 0 : groups - 1;
        int           dead = variant == 0 ? int'($urandom % k_size) : k_size - 1;
        window_sums_t s = blank_sums(mode);
        for (int group = 0; group < groups; group++) begin
          big_t variance   [LANES];
          big_t channel_sum[LANES];
          for (int c = 0; c < LANES; c++) begin
            variance[c] = variant == 0 ? 1500 + $urandom % 40 : 100000 + $urandom % 2000;
            channel_sum[c] = variant == 0 ? window_size * big_t'(int'($urandom % 20) - 10) :
                window_size * big_t'(int'($urandom % 200) - 100);
          end
          if (group == dead_group) begin
            variance[dead] = 0;
            channel_sum[dead] = variant == 0 ? 0 : window_size * 1000;
          end
          build_group(s, group, mode, w, variance, channel_sum, 0);
        end
        spread_edges(variant == 0 ? "zero-variance channel" : "stuck channel", s, default_cfg(w),
                     mode);
      end
    end
  endtask

  // All-zero sums (SP = 0) at every QUAL_SPREAD, and a silent group beside a patterned one
  task automatic silent_windows();
    foreach (mode_list[i]) begin
      mode_e mode = mode_list[i];
      int    k_size = group_size(mode);
      for (int index = 0; index < 3; index++) begin
        cal_cfg_t     cfg = default_cfg(8);
        window_sums_t s = blank_sums(mode);
        expect_t      ex;
        cfg.spread = index == 0 ? 16'd16384 : index == 1 ? 16'd0 : 16'hffff;
        spread_window(s, cfg, mode, ex);
        for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
          check(!ex.fails[group][6] && ex.shift[group] == 0 && ex.spread_scale[group] == 0,
                "silent window must pass check 6");
        end
        $display("spread silent %s QUAL_SPREAD %0d: fails %b %b", mode.name(), cfg.spread,
                 ex.fails[1], ex.fails[0]);
      end
      if (mode == MODE_DUAL) begin
        for (int silent = 0; silent < 2; silent++) begin
          window_sums_t s = '0;
          big_t         variance[LANES];
          big_t         zeros   [LANES];
          for (int c = 0; c < LANES; c++) zeros[c] = 0;
          cosine_pattern(variance, k_size, 3.0e7, 0.26, 1, 0.3);
          build_group(s, 1 - silent, mode, 12, variance, zeros, 0);
          spread_edges("silent beside a pattern", s, default_cfg(12), mode);
        end
      end
    end
  endtask

  // QUAL_SPREAD 0 passes only equal V', 0xffff fails only a pattern of amplitude 1 and more
  task automatic extreme_spreads();
    foreach (mode_list[i]) begin
      mode_e mode = mode_list[i];
      int    k_size = group_size(mode);
      for (int variant = 0; variant < 5; variant++) begin
        int           w = 8 + int'($urandom % 9);
        int           j = 4 + int'($urandom % 6);
        cal_cfg_t     cfg = default_cfg(w);
        window_sums_t s = blank_sums(mode);
        expect_t      ex;
        logic         fails;
        string        name;
        cfg.spread = variant < 3 ? 16'd0 : 16'hffff;
        for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
          big_t variance[LANES];
          big_t zeros   [LANES];
          big_t target = 0;
          int   odd = int'($urandom % k_size);
          for (int c = 0; c < LANES; c++) begin
            zeros[c] = 0;
            variance[c] = 1500;
          end
          unique case (variant)
            0: name = "equal variances";
            1: begin
              name = "one LSB apart";
              variance[odd] = 1501;
            end
            2: begin
              // the scatter sits below 2^t, so V' are equal
              big_t level;
              name   = "scatter below 2^t";
              target = (big_t'(1) << (w + 16 + j)) - 1;
              level  = (((target >> w) / k_size - (big_t'(1) << j)) >> j) << j;
              for (int c = 0; c < LANES; c++) variance[c] = level + big_t'($urandom % (1 << j));
            end
            3: begin
              name = "rho 0.995";
              cosine_pattern(variance, k_size, 1.0e6, 0.995, 2 * int'($urandom % (k_size / 2)) + 1,
                             2.0 * PI * uniform());
            end
            default: begin
              name = "one channel holds all";
              for (int c = 0; c < LANES; c++) variance[c] = 0;
              variance[odd] = 1500 * k_size;
            end
          endcase
          build_group(s, group, mode, w, variance, zeros, target);
        end
        ex = model(s, cfg, mode);
        fails = variant == 1 || variant == 4;
        for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
          check(ex.fails[group] == spread_fail(fails) && (variant != 2 || ex.shift[group] == j),
                $sformatf(
                "%s at QUAL_SPREAD %0d: model fails %b, t %0d",
                name,
                cfg.spread,
                ex.fails[group],
                ex.shift[group]
                ));
        end
        spread_edges(name, s, cfg, mode);
      end
    end
  endtask

  // Band-limited Gaussian windows at W = 256 and t from 0 to 17. At K >= 16 the spread check fails
  // about once in 10^7 windows, so every one must pass. At K = 4 and 8 a failure is possible and
  // only counted.
  task automatic steady_noise();
    foreach (mode_list[i]) begin
      mode_e mode = mode_list[i];
      int    k_size = group_size(mode);
      int    failed = 0;
      int    decided = 0;
      for (int index = 0; index < 24; index++) begin
        real          amp = index % 3 == 0 ? 62.0 : index % 3 == 1 ? 3000.0 : 20000.0;
        window_sums_t s;
        expect_t      ex;
        s = make_sums(mode, 8, source(SRC_BAND, 0.0, amp), source(SRC_BAND, 0.0, amp));
        spread_window(s, default_cfg(8), mode, ex);
        for (int group = 0; group < (mode == MODE_DUAL ? 2 : 1); group++) begin
          decided++;
          if (ex.fails[group][6]) failed++;
          if (k_size >= 16) begin
            check(ex.pass[group], $sformatf(
                  "steady noise amplitude %0.0f K=%0d group %0d must pass, fails %b",
                  amp,
                  k_size,
                  group,
                  ex.fails[group]
                  ));
          end
        end
      end
      $display("spread steady noise %s K=%0d: %0d of %0d group decisions fail check 6",
               mode.name(), k_size, failed, decided);
    end
  endtask

  // Every window of the spread tasks again in random order, so each follows a different one
  task automatic replay_spread_windows();
    expect_t ex;
    for (int round = 0; round < 2; round++) begin
      spread_windows.shuffle();
      foreach (spread_windows[index]) begin
        run_window(spread_windows[index].sums, spread_windows[index].cfg,
                   spread_windows[index].mode, -1, ex);
      end
    end
    $display("spread windows replayed back to back: %0d", 2 * spread_windows.size());
  endtask

  task automatic random_windows(input int count);
    for (int index = 0; index < count; index++) begin
      mode_e        mode = mode_e'($urandom % 2);
      int           w = WINDOW_LOG2_MIN + $urandom % (WINDOW_LOG2_MAX - WINDOW_LOG2_MIN + 1);
      cal_cfg_t     cfg = default_cfg(w);
      expect_t      ex;
      int           restart_at;
      window_sums_t s;
      if ($urandom % 2 == 1) begin
        cfg.bw_lo   = 16'($urandom);
        cfg.bw_hi   = 16'($urandom);
        cfg.lag     = 16'($urandom);
        cfg.power   = $urandom >> ($urandom % 32);
        cfg.clip    = 16'($urandom % 48);
        cfg.var_min = 16'($urandom);
        cfg.spread  = 16'($urandom);
      end
      s = $urandom % 2 == 0 ? random_spread_sums(mode, w) : random_sums(mode, w, $urandom % 4);
      if ($urandom % 2 == 1) begin
        big_t bound;
        bound = spread_bound(model(s, cfg, mode), mode == MODE_DUAL ? int'($urandom % 2) : 0);
        bound = bound + big_t'($urandom % 3) - 1;
        if (bound >= 0 && bound <= 16'hffff) cfg.spread = 16'(bound);
      end
      restart_at = $urandom % 8 == 0 ? int'($urandom % (DECIDE_CYCLE + 2)) : -1;
      run_window(s, cfg, mode, restart_at, ex);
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
    good = make_sums(MODE_DUAL, 9, source(SRC_BAND, 0.0, 6000.0), source(SRC_TONE, 0.1, 8000.0));
    bad  = make_sums(MODE_DUAL, 9, source(SRC_SILENCE, 0.0, 0.0), source(SRC_TONE, 0.1, 8000.0));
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
    good = make_sums(MODE_SINGLE, 9, source(SRC_BAND, 0.0, 6000.0), source(SRC_SILENCE, 0.0, 0.0));
    ex   = model(good, cfg, MODE_SINGLE);
    check(ex.pass[0], "sequence: good single window must pass");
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
    s  = make_sums(MODE_SINGLE, 8, source(SRC_BAND, 0.0, 6000.0), source(SRC_BAND, 0.0, 6000.0));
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
    spread_patterns();
    spread_tones();
    shift_edges();
    dead_channels();
    silent_windows();
    extreme_spreads();
    steady_noise();
    replay_spread_windows();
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
