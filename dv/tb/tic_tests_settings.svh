// QUALIFICATION BOUNDS

// Every qualification bound but QUAL_CLIP is set one step beyond and then exactly on the last value
// that a steady input still passes, as measured on the output stream of an earlier window, so that
// one window fails the check and the next passes it. Without converter noise the input repeats
// every four frames and the loops stay frozen, so every window of a steady input gives the same
// sums. +EST_W sets the window and +CHECKS the checks to run, as a mask of their QUAL_STATUS bits.
class tic_test_qual_bounds extends tic_test_qual_cases;
  localparam real LowAmplitude = 4.0;  // LSB, an output power near twice the reset floor
  localparam int CheckCount = 7;
  int check_mask;
  int window_log2;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new(vif, seed);
    name = "qual_bounds";
    check_mask = 'h6F;
    window_log2 = 8;
    void'($value$plusargs("CHECKS=%d", check_mask));
    void'($value$plusargs("EST_W=%d", window_log2));
    watchdog_cycles = 100000 + 100 * (longint'(1) << window_log2);
  endfunction

  function int bound_address(int index);
    case (index)
      0: return ADDR_QUAL_BW_LO;
      1: return ADDR_QUAL_BW_HI;
      2: return ADDR_QUAL_LAG;
      3: return ADDR_QUAL_POWER;
      5: return ADDR_QUAL_VAR;
      default: return ADDR_QUAL_SPREAD;
    endcase
  endfunction

  function longint bound_reset(int index);
    case (index)
      0: return 131;
      1: return 32768;
      2: return 6144;
      3: return 1024;
      5: return 32768;
      default: return 16384;
    endcase
  endfunction

  function longint bound_of(cal_regs_t cfg, int index);
    case (index)
      0: return cfg.bw_lo;
      1: return cfg.bw_hi;
      2: return cfg.lag;
      3: return cfg.power;
      5: return cfg.var_min;
      default: return cfg.spread;
    endcase
  endfunction

  function string bound_name(int index);
    case (index)
      0: return "QUAL_BW_LO";
      1: return "QUAL_BW_HI";
      2: return "QUAL_LAG";
      3: return "QUAL_POWER";
      5: return "QUAL_VAR";
      default: return "QUAL_SPREAD";
    endcase
  endfunction

  // The bandwidth-high and spread checks pass below their bound, the others above it
  function bit bound_is_upper(int index);
    return index == 1 || index == 6;
  endfunction

  // Input of every group for a check: a low tone for the power floor, a tone with a second tone at
  // fs/K for the variance ratio (the second tone is a constant in each channel and only adds to the
  // group variance), and a full tone otherwise. A tone at 3 fs/(4K) makes a whole number of cycles
  // in every channel over a window, so the channel variances do not depend on where a window starts.
  function int input_of(int index);
    case (index)
      3: return 1;
      5: return 2;
      default: return 0;
    endcase
  endfunction

  task set_bound_input(int kind);
    int k = channels();
    for (int g = 0; g < LANES / k; g++) begin
      env.fe.set_silence(g);
      case (kind)
        1: env.fe.add_tone(g, LowAmplitude, 0.75 / real'(k), 0.4 + real'(g));
        2: begin
          env.fe.add_tone(g, 1000.0, 0.75 / real'(k), 0.4 + real'(g));
          env.fe.add_tone(g, 700.0, 1.0 / real'(k), 0.3);
        end
        default: env.fe.add_tone(g, 1500.0, 0.75 / real'(k), 0.4 + real'(g));
      endcase
    end
  endtask

  // Smallest r with r^2 >= x
  function wide_t root_up(wide_t x);
    wide_t root = 0;
    for (int b = 62; b >= 0; b--) begin
      wide_t trial = root | (wide_t'(1) <<< b);
      if (trial * trial <= x) root = trial;
    end
    return (root * root == x) ? root : root + 1;
  endfunction

  // Fail reasons of group g over the window first..last by the checks of the qualification table,
  // from the recorded stream, with the statistic of every check in the units of its register and
  // its limit: the largest bound that the window still passes for a check with a lower bound, the
  // smallest for a check with an upper bound. Products and quotients are formed wide, so that they
  // stay exact up to the longest window.
  function bit [6:0] window_checks(int g, longint first, longint last, cal_regs_t cfg,
                                   output real statistic[CheckCount],
                                   output longint limit[CheckCount], output bit complete);
    int k = channels();
    int kappa = $clog2(k);
    int lo = g * k;
    int w = cfg.window_log2;
    wide_t window = wide_t'(1) <<< w;
    wide_t spread_num;
    wide_t spread_den;
    wide_t spread_limit;
    longint sc1 = 0;
    longint sc2 = 0;
    longint sp = 0;
    longint sum_s1 = 0;
    longint sv = 0;
    longint clips = 0;
    longint group_var;
    longint s1[LANES];
    longint s2[LANES];
    longint variance[LANES];
    bit [6:0] reasons = '0;
    foreach (statistic[i]) begin
      statistic[i] = 0.0;
      limit[i] = -1;
    end
    complete = 1;
    for (longint n = first - 1; n <= last; n++)
    if (!probe.data.exists(n)) begin
      complete = 0;
      return '0;
    end
    for (int c = 0; c < k; c++) begin
      s1[c] = 0;
      s2[c] = 0;
    end

    // sums over every slot of the window
    for (longint n = first; n <= last; n++) begin
      if (((probe.clip[n] >> lo) & ((LANES'(1) << k) - LANES'(1))) != 0) clips++;
      for (int c = 0; c < k; c++) begin
        longint z = longint'(probe.z(n, lo + c));
        longint one = (c >= 1) ? longint'(probe.z(
            n, lo + c - 1
        )) : longint'(probe.z(
            n - 1, lo + c - 1 + k
        ));
        longint two = (c >= 2) ? longint'(probe.z(
            n, lo + c - 2
        )) : longint'(probe.z(
            n - 1, lo + c - 2 + k
        ));
        s1[c] += z;
        s2[c] += z * z;
        sc1 += (z - one) * (z - one);
        sc2 += (z - two) * (z - two);
      end
    end
    for (int c = 0; c < k; c++) begin
      variance[c] = longint'((window * wide_t'(s2[c]) - wide_t'(s1[c]) * wide_t'(s1[c])) >>> (2 * w));
      sv += variance[c];
      sum_s1 += s1[c];
      sp += s2[c];
    end
    group_var = longint'((wide_t'(k) * window * wide_t'(sp) - wide_t'(sum_s1) * wide_t'(sum_s1))
                         >>> (2 * w + 2 * kappa));

    // checks
    reasons[0] = !((wide_t'(sc1) <<< 14) >= wide_t'(sp) * wide_t'(cfg.bw_lo));
    reasons[1] = !((wide_t'(sc1) <<< 14) <= wide_t'(sp) * wide_t'(cfg.bw_hi));
    reasons[2] = !((wide_t'(sc2) <<< 12) > wide_t'(sc1) * wide_t'(cfg.lag));
    reasons[3] = !(wide_t'(sp) >= (wide_t'(cfg.power) <<< (w + kappa)));
    reasons[4] = !(clips < cfg.clip);
    reasons[5] = !((wide_t'(sv) <<< 16) > wide_t'(cfg.var_min) * wide_t'(k) * wide_t'(group_var));

    // variance spread, SD 2^33 against (QUAL_SPREAD K G')^2
    spread_terms(variance, k, w, sp, group_var, spread_num, spread_den);
    spread_num   = spread_num <<< 33;
    spread_limit = wide_t'(cfg.spread) * spread_den;
    if (spread_num > spread_limit * spread_limit) reasons[6] = 1;

    // statistics in register units and the limits
    if (sp != 0) begin
      statistic[0] = real'(sc1) * 16384.0 / real'(sp);
      statistic[1] = statistic[0];
      limit[0] = longint'((wide_t'(sc1) <<< 14) / wide_t'(sp));
      limit[1] = longint'(((wide_t'(sc1) <<< 14) + wide_t'(sp) - 1) / wide_t'(sp));
    end
    if (sc1 != 0) begin
      statistic[2] = real'(sc2) * 4096.0 / real'(sc1);
      limit[2] = longint'(((wide_t'(sc2) <<< 12) - 1) / wide_t'(sc1));
    end
    statistic[3] = real'(sp) / real'(longint'(1) << (w + kappa));
    limit[3] = sp >> (w + kappa);
    statistic[4] = real'(clips);
    if (group_var != 0) begin
      statistic[5] = real'(sv) * 65536.0 / (real'(k) * real'(group_var));
      limit[5] = longint'(((wide_t'(sv) <<< 16) - 1) / (wide_t'(k) * wide_t'(group_var)));
    end
    if (spread_den != 0) begin
      wide_t root = root_up(spread_num);
      statistic[6] = $sqrt(real'(spread_num)) / real'(spread_den);
      limit[6] = longint'((root + spread_den - 1) / spread_den);
    end
    return reasons;
  endfunction

  // Decision of the first window that starts after the present slot, with QUAL_STATUS read before
  // the next decision
  task next_decision(output tic_window decided, output bit [31:0] status);
    longint from = slot_now() + 2;
    longint size = longint'(1) << window_log2;
    probe.arm(sb.model.slot0_edge, from - 2, from + 2 * size + 2);
    wait_window_after(from);
    rd(ADDR_QUAL_STATUS, status);
    decided = sb.model.last_decision;
    check(slot_now() < decided.last + DECIDE_EDGE + size, $sformatf(
          "QUAL_STATUS read after the decision of window %0d..%0d and before the next one",
          decided.first,
          decided.last
          ));
  endtask

  // QUAL_STATUS of a decided window against the stream. Only check index may fail, and it must
  // fail exactly when expect_fail is set. Returns the smallest and largest limit of the check over
  // the groups.
  task check_window(string tag, int index, bit expect_fail, tic_window decided, bit [31:0] status,
                    output longint low, output longint high);
    low  = -1;
    high = -1;
    for (int g = 0; g < LANES / channels(); g++) begin
      real statistic[CheckCount];
      longint limit[CheckCount];
      bit complete;
      bit [6:0] reasons = status[8*g+:7];
      bit passed = status[8*g+7];
      bit [6:0] want = expect_fail ? 7'(1 << index) : 7'b0;
      bit [6:0] expected = window_checks(
          g, decided.first, decided.last, decided.cfg, statistic, limit, complete
      );
      note($sformatf(
           "%s, group %0d: %s %0d, statistic %0.3f, limit %0d, reasons %b",
           tag,
           g,
           bound_name(
               index
           ),
           bound_of(
               decided.cfg, index
           ),
           statistic[index],
           limit[index],
           reasons
           ));
      check(complete && reasons == expected, $sformatf(
            "%s group %0d: reasons %b, the checks on the output stream give %b",
            tag,
            g,
            reasons,
            expected
            ));
      check(reasons == want, $sformatf(
            "%s group %0d: reasons %b, expected %b", tag, g, reasons, want));
      check(passed == (reasons == 0), "qualified bit is the absence of fail reasons");
      if (low < 0 || limit[index] < low) low = limit[index];
      if (limit[index] > high) high = limit[index];
    end
  endtask

  // Measure the limit at the reset bound, then set the bound one step beyond the limit of the
  // group nearest to it, so that every group fails, and then on the limit of the group nearest to
  // it, so that every group passes and that group by the least step
  task bound_case(int index);
    tic_window decided;
    bit [31:0] status;
    longint low;
    longint high;
    longint value[2];
    longint limit = (index == 3) ? 64'hFFFF_FFFF : 64'hFFFF;
    string tag = $sformatf("%s, mode %0d", bound_name(index), sb.model.mode);
    next_decision(decided, status);
    check(bound_of(decided.cfg, index) == bound_reset(index), {tag, ": window at the reset bound"});
    check_window({tag, " at reset"}, index, 0, decided, status, low, high);
    if (bound_is_upper(index)) begin
      value[0] = low - 1;
      value[1] = high;
    end else begin
      value[0] = high + 1;
      value[1] = low;
    end
    for (int side = 0; side < 2; side++) begin
      bit fail = side == 0;
      longint nearest;
      string where = fail ? "one step beyond" : "on";
      check(value[side] > 0 && value[side] <= limit, $sformatf(
            "%s: bound %0d within the register", tag, value[side]));
      if (value[side] <= 0 || value[side] > limit) continue;
      wr(bound_address(index), 32'(value[side]));
      next_decision(decided, status);
      check(bound_of(decided.cfg, index) == value[side], $sformatf(
            "%s: window at bound %0d", tag, value[side]));
      check_window($sformatf("%s, %s the limit", tag, where), index, fail, decided, status, low,
                   high);
      nearest = (bound_is_upper(index) == fail) ? low : high;
      check(nearest == value[side] + (fail ? (bound_is_upper(index) ? 1 : -1) : 0), $sformatf(
            "%s: the nearest group's limit %0d sits %s bound %0d", tag, nearest, where, value[side]
            ));
      if (index == 3 && !fail)
        check(low >= value[side] && high <= 6 * value[side], $sformatf(
              "%s: output power between QUAL_POWER and six times it", tag));
    end
    wr(bound_address(index), 32'(bound_reset(index)));
  endtask

  task bound_cases();
    int kind = -1;
    for (int index = 0; index < CheckCount; index++) begin
      if (index == 4 || !check_mask[index]) continue;
      if (input_of(index) != kind) begin
        kind = input_of(index);
        set_bound_input(kind);
      end
      bound_case(index);
    end
  endtask

  virtual task body();
    probe = new();
    env.mon.add_listener(probe);
    quiet_mismatch(0.02, 0.0);
    env.fe.noise_rms = 0.0;
    env.traffic.sync_period = 0;
    hw_reset();
    wr(ADDR_ACQ_SETTLED, 255);
    wr(ADDR_EST_WINDOW, 32'(window_log2));
    set_est(1, 12);
    freeze(1);
    note($sformatf("window 2^%0d, checks %b", window_log2, 7'(check_mask)));
    bound_cases();
    switch_mode_now(1);
    bound_cases();
    read_plane_status();
    check(sb.model.loop_runs == 0, $sformatf("no loop ran while frozen (%0d)", sb.model.loop_runs));
  endtask
endclass

function automatic tic_test settings_test_for(string name, virtual tic_tb_if vif,
                                              longint unsigned seed);
  case (name)
    "qual_bounds": begin
      tic_test_qual_bounds t = new(vif, seed);
      return t;
    end
    default: return null;
  endcase
endfunction
