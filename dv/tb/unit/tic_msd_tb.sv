// Unit testbench of tic_msd against a slot-level model of the calibration plane specification.
module tic_msd_tb;
  import tic_pkg::*;

  localparam int unsigned RING = 64;
  localparam longint ACC_LIMIT = 64'sd1 <<< ACC_W;
  localparam int COUNT_LIMIT = 1 << 17;
  localparam int TAP_EDGE = LATENCY;  // slot n is sampled from the tap at edge n + 15
  localparam int TAKE_EDGE = LATENCY + EST_DELAY;  // the estimators take slot n at edge n + 48
  localparam int TERMS_EDGE = TAKE_EDGE - 2;  // terms_o shows slot n after edge n + 46

  // Data styles of the generated input
  typedef enum int {
    STYLE_UNIFORM,
    STYLE_SMALL,
    STYLE_ALTERNATE,
    STYLE_TONE,
    STYLE_RAILS
  } style_e;

  typedef struct packed {
    logic                valid;
    logic                restart;
    mode_e               mode;
    gen_t                gen;
    logic [GROUPS-1:0]   disc;
    logic [LANES-1:0]    clip;
    sample_t [LANES-1:0] z;
  } slot_t;

  // Per-slot window bookkeeping of the model
  typedef struct {
    bit     first;
    bit     last;
    longint pos;
    longint window;  // first slot of its window
  } place_t;

  typedef struct {
    bit         latched;
    cal_cfg_t   cfg;
    logic [1:0] block;
    logic [1:0] window;   // window mode, before block mode
  } window_rec_t;

  typedef struct {
    longint sum_c1[GROUPS];
    longint sum_c2[GROUPS];
    longint sum_p[GROUPS];
    longint clips[GROUPS];
    longint sum_z[LANES];
    longint sum_zz[LANES];
  } sums_t;

  typedef struct {
    logic [GROUPS-1:0] pass;
    mode_e             mode;
  } decision_rec_t;

  typedef struct {
    mode_e    mode;
    gen_t     gen;
    cal_cfg_t cfg;
  } done_rec_t;

  // SETTINGS
  string          test_name;
  int             seed;
  longint         slots;
  int             errors;
  int             checks;

  // DUT
  logic           clk;
  logic           rst_n;
  out_frame_t     tap;
  cal_cfg_t       cfg;
  msd_ctrl_t      ctrl;
  qual_decision_t decision;
  window_t        window;
  window_sums_t   sums;
  tap_terms_t     terms;
  msd_state_t     state;
  msd_state_t     snapshot;

  tic_msd dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .tap_i     (tap),
      .cfg_i     (cfg),
      .ctrl_i    (ctrl),
      .decision_i(decision),
      .window_o  (window),
      .sums_o    (sums),
      .terms_o   (terms),
      .state_o   (state),
      .snapshot_o(snapshot)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // STIMULUS STATE
  slot_t ring[RING];
  place_t place[RING];
  logic [GROUPS-1:0] bound_clear[RING];  // sequencer clear bound to a window start at the tap
  window_rec_t windows[longint];
  decision_rec_t decide_at[longint];  // edge -> decision applied at that edge
  done_rec_t done_at[longint];
  bit start_at[longint];
  bit restart_at[longint];
  longint generated;  // slots generated so far
  mode_e gen_mode;
  gen_t gen_gen;
  style_e style;
  int style_left;
  real tone_freq;
  real tone_amp;
  longint planned_restart;
  int clip_burst;
  real p_restart;
  real p_invalid;
  real p_clip;
  real p_disc;
  real p_clear;
  bit s4_test;
  bit block_test;
  bit clip_test;
  bit window_test;
  real p_track;

  // MODEL STATE
  longint live[LANES][LAGS];
  longint committed[LANES][LAGS];
  longint held[LANES][LAGS];  // committed as the last decision left it
  window_rec_t tap_rec;  // parameters latched at the tap
  window_rec_t term_rec;  // copied as a window's first slot enters the term stage
  window_rec_t acc_rec;  // copied as it enters the accumulator stage
  int count[GROUPS];
  int count_committed[GROUPS];
  bit valid_flag[GROUPS];
  bit pending[GROUPS];
  longint current_window;
  longint latched_beta;
  bit beta_known;
  sums_t running;
  sums_t lane_out;  // lane sums of the last ended window
  sums_t group_out;  // group sums of the last ended window
  sums_t lane_pending;
  sums_t group_pending;
  done_rec_t ended_expect;
  done_rec_t ended_pending;
  longint ended_edge;
  bit ended_known;
  longint lane_out_edge;
  longint group_out_edge;
  longint max_acc;
  longint windows_done;
  longint eligible_updates;
  longint restarts_seen;
  longint block_full_slots;  // eligible in block mode with N slots already summed
  longint rounded_updates;  // recursive updates with k > 16
  longint commits;
  longint restores;
  longint clears;
  longint late_clears;  // requested in the cycle before the window start
  longint window_clears;
  longint window_updates;
  longint window_commits;
  longint window_restores;
  longint window_nonzero_restores;  // live sum dropped by a failed window
  longint edge_track_changes;  // track changed at edge S + 16 or in the cycle before it

  // Inputs driven for the cycle before the edge being modelled
  cal_cfg_t drv_cfg;
  msd_ctrl_t drv_ctrl;
  qual_decision_t drv_decision;

  // HELPERS
  function automatic int group_size(input mode_e mode);
    return mode == MODE_SINGLE ? LANES : HALF_LANES;
  endfunction

  function automatic int groups_of(input mode_e mode);
    return mode == MODE_SINGLE ? 1 : 2;
  endfunction

  function automatic slot_t slot_at(input longint n);
    if (n < 0) return '0;
    return ring[n%RING];
  endfunction

  function automatic longint square(input longint value);
    return value * value;
  endfunction

  // u_L(c) of channel c of group g in slot n, as written in the specification
  function automatic longint diff_sq(input longint n, input int g, input int c, input int lag);
    slot_t cur;
    slot_t prev;
    int    k;
    cur  = slot_at(n);
    prev = slot_at(n - 1);
    k    = group_size(cur.mode);
    if (c >= lag) begin
      return square(longint'(cur.z[g*k+c]) - longint'(cur.z[g*k+c-lag]));
    end
    return square(longint'(cur.z[g*k+c]) - longint'(prev.z[g*k+c-lag+k]));
  endfunction

  function automatic bit group_clipped(input slot_t s, input mode_e mode, input int g);
    int k;
    k = group_size(mode);
    for (int c = 0; c < k; c++) begin
      if (s.clip[g*k+c]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit eligible(input longint n, input int g);
    slot_t cur;
    cur = slot_at(n);
    if (n < 0 || !cur.valid || cur.disc[g]) return 1'b0;
    if (g >= groups_of(cur.mode)) return 1'b0;
    for (longint m = n - 1; m <= n + 1; m++) begin
      if (group_clipped(slot_at(m), cur.mode, g)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Equation (11) in the form of the specification, and equation (10)
  function automatic longint recursion(input longint state, input longint x, input int k);
    if (k <= 16) return state - (state >>> k) + (x <<< (16 - k));
    return state - (state >>> k) + ((x + (64'sd1 <<< (k - 17))) >>> (k - 16));
  endfunction

  function automatic sums_t empty_sums();
    sums_t empty;
    for (int g = 0; g < GROUPS; g++) begin
      empty.sum_c1[g] = 0;
      empty.sum_c2[g] = 0;
      empty.sum_p[g]  = 0;
      empty.clips[g]  = 0;
    end
    for (int l = 0; l < LANES; l++) begin
      empty.sum_z[l]  = 0;
      empty.sum_zz[l] = 0;
    end
    return empty;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, what);
  endtask

  // MODEL: ONE EDGE
  task automatic clear_group(input int g, input mode_e mode);
    int k;
    k = group_size(mode);
    if (g < groups_of(mode)) begin
      for (int c = 0; c < k; c++) begin
        for (int lag = 0; lag < LAGS; lag++) begin
          live[g*k+c][lag]      = 0;
          committed[g*k+c][lag] = 0;
        end
      end
    end
    count[g]           = 0;
    count_committed[g] = 0;
  endtask

  task automatic update_slot(input longint n);
    slot_t       cur;
    window_rec_t rec;
    int          k;
    int          b;
    int          beta;
    cur = slot_at(n);
    rec = acc_rec;
    k   = group_size(cur.mode);
    for (int g = 0; g < groups_of(cur.mode); g++) begin
      if (!eligible(n, g)) continue;
      if (!rec.latched) fail("eligible slot before its window parameters");
      eligible_updates++;
      b    = rec.cfg.block_log2;
      beta = rec.cfg.beta_k;
      for (int c = 0; c < k; c++) begin
        for (int lag = 0; lag < LAGS; lag++) begin
          longint u;
          u = diff_sq(n, g, c, lag + 1);
          if (rec.window[g]) begin
            live[g*k+c][lag] += u;
            if (c == 0 && lag == 0) window_updates++;
          end else if (rec.block[g]) begin
            if (count[g] < (1 << b)) live[g*k+c][lag] += u;
            else if (c == 0 && lag == 0) block_full_slots++;
          end else begin
            if (c == 0 && lag == 0 && beta > 16) rounded_updates++;
            live[g*k+c][lag] = recursion(live[g*k+c][lag], u, beta);
          end
          if (live[g*k+c][lag] >= ACC_LIMIT) begin
            fail($sformatf("model accumulator past 2^48: lane %0d lag %0d", g * k + c, lag + 1));
          end
          if (live[g*k+c][lag] > max_acc) max_acc = live[g*k+c][lag];
        end
      end
      if (count[g] < COUNT_LIMIT) count[g]++;
    end
  endtask

  task automatic add_sums(input longint n);
    slot_t cur;
    int    k;
    cur = slot_at(n);
    k   = group_size(cur.mode);
    for (int l = 0; l < LANES; l++) begin
      running.sum_z[l] += longint'(cur.z[l]);
      running.sum_zz[l] += square(longint'(cur.z[l]));
    end
    for (int g = 0; g < groups_of(cur.mode); g++) begin
      for (int c = 0; c < k; c++) begin
        running.sum_c1[g] += diff_sq(n, g, c, 1);
        running.sum_c2[g] += diff_sq(n, g, c, 2);
        running.sum_p[g] += square(longint'(cur.z[g*k+c]));
      end
      if (group_clipped(cur, cur.mode, g) && running.clips[g] < 65535) running.clips[g]++;
    end
  endtask

  task automatic model_edge(input longint edge_number);
    longint s;
    longint r;
    longint n;
    s = edge_number - TAP_EDGE;
    r = s - 1;
    n = edge_number - TAKE_EDGE;

    // Estimators take slot n: restart clear, sequencer clear, update
    if (n >= 0) begin
      if (slot_at(n).restart) begin
        restarts_seen++;
        for (int g = 0; g < GROUPS; g++) begin
          clear_group(g, MODE_DUAL);
          valid_flag[g] = 1'b0;
        end
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (bound_clear[n%RING][g]) begin
          clear_group(g, slot_at(n).mode);
          clears++;
        end
      end
      // Window mode clears C and the count, live and committed, at every window start
      if (place[n%RING].first) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (acc_rec.window[g]) begin
            clear_group(g, slot_at(n).mode);
            window_clears++;
          end
        end
      end
      update_slot(n);
    end

    // Decision of the window that ends on slot n, after its update
    if (drv_decision.decide) begin
      decision_rec_t d;
      int            k;
      d = decide_at[edge_number];
      k = group_size(d.mode);
      if (d.pass != drv_decision.pass) fail("testbench decision bookkeeping");
      if (n < 0 || place[n%RING].last !== 1'b1) fail("decision not on the last slot of a window");
      for (int g = 0; g < GROUPS; g++) begin
        if (g < groups_of(d.mode)) begin
          for (int c = 0; c < k; c++) begin
            for (int lag = 0; lag < LAGS; lag++) begin
              if (d.pass[g]) begin
                committed[g*k+c][lag] = live[g*k+c][lag];
                held[g*k+c][lag]      = live[g*k+c][lag];
              end else begin
                if (acc_rec.window[g] && c == 0 && lag == 0 && live[g*k+c][lag] != 0) begin
                  window_nonzero_restores++;
                end
                live[g*k+c][lag] = committed[g*k+c][lag];
              end
            end
          end
        end
        if (g < groups_of(d.mode)) begin
          if (d.pass[g]) commits++;
          else restores++;
          if (acc_rec.window[g] && d.pass[g]) window_commits++;
          if (acc_rec.window[g] && !d.pass[g]) window_restores++;
        end
        if (d.pass[g]) begin
          count_committed[g] = count[g];
          valid_flag[g]      = 1'b1;
        end else begin
          count[g] = count_committed[g];
        end
      end
    end

    // Window parameters on their way to the estimators, each copy from the one before the edge
    if (n + 1 >= 0 && place[(n+1)%RING].first) acc_rec = term_rec;
    if (n + 2 >= 0 && place[(n+2)%RING].first) begin
      term_rec = tap_rec;
      latched_beta = term_rec.cfg.beta_k;
      beta_known = term_rec.latched;
    end

    // A sequencer clear binds to the window start at the tap, at edge S + 16
    for (int g = 0; g < GROUPS; g++) pending[g] |= drv_ctrl.clear[g];
    if (r >= 0 && place[r%RING].first) begin
      bound_clear[r%RING] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (pending[g]) begin
          bound_clear[r%RING][g] = 1'b1;
          if (drv_ctrl.clear[g]) late_clears++;
        end
        pending[g] = 1'b0;
      end
    end else if (r >= 0) begin
      bound_clear[r%RING] = '0;
    end

    // Window parameters as they stand after edge S + 16
    if (s - 2 >= 0 && place[(s-2)%RING].first) begin
      window_rec_t rec;
      rec.latched  = 1'b1;
      rec.cfg      = drv_cfg;
      rec.block    = drv_cfg.recursive ? '0 : drv_ctrl.acquire;
      rec.window   = drv_ctrl.track;
      windows[s-2] = rec;
      tap_rec      = rec;
    end

    // Window counting of slot s at the tap
    if (s >= 0) begin
      place_t p;
      slot_t  cur;
      bit     start;
      cur = slot_at(s);
      start = s == 0 || place[(s-1)%RING].last || cur.restart;
      p.first = start;
      p.pos = start ? 0 : place[(s-1)%RING].pos + 1;
      p.window = start ? s : place[(s-1)%RING].window;
      if (start) begin
        window_rec_t fresh;
        fresh.latched = 1'b0;
        fresh.cfg = '0;
        fresh.block = '0;
        fresh.window = '0;
        windows[s] = fresh;
        start_at[s+16] = 1'b1;
        if (cur.restart) restart_at[s+16] = 1'b1;
        current_window = s;
        running = empty_sums();
      end
      p.last = windows[p.window].latched &&
          p.pos == (longint'(1) << windows[p.window].cfg.window_log2) - 1;
      place[s%RING] = p;
      add_sums(s);
      if (p.last) begin
        done_rec_t dr;
        decision_rec_t dec;
        windows_done++;
        dr.mode = cur.mode;
        dr.gen = cur.gen;
        dr.cfg = windows[p.window].cfg;
        done_at[s+CAL_SUMS] = dr;
        ended_pending = dr;
        ended_edge = s + 16;
        lane_pending = running;
        group_pending = running;
        lane_out_edge = s + 16;
        group_out_edge = s + CAL_SUMS;
        dec.mode = cur.mode;
        dec.pass = s4_test || block_test ? 2'b11 : 2'($urandom_range(0, 3));
        if (cur.mode == MODE_SINGLE) dec.pass[1] = 1'b0;
        decide_at[s+CAL_DECIDE] = dec;
        if (!s4_test && !block_test && $urandom_range(0, 4) == 0) begin
          // restarts clearing right after the decision edge E + 48, or later
          planned_restart = s + 1 +
              ($urandom_range(0, 1) ? $urandom_range(0, 40) : $urandom_range(0, 2));
        end
      end
    end

    if (edge_number == ended_edge) begin
      ended_expect = ended_pending;
      ended_known  = 1'b1;
    end
    if (edge_number == lane_out_edge) lane_out = lane_pending;
    if (edge_number == group_out_edge) group_out = group_pending;
  endtask

  // CHECKS AFTER AN EDGE
  task automatic check_outputs(input longint edge_number);
    longint s;
    longint t;
    s = edge_number - TAP_EDGE;
    checks++;

    // Window pulses
    if (window.start !== start_at.exists(edge_number)) fail("window start pulse");
    if (window.restart !== restart_at.exists(edge_number)) fail("window restart pulse");
    if (window.done !== done_at.exists(edge_number)) begin
      fail($sformatf("window done pulse at edge %0d", edge_number));
    end
    if (done_at.exists(edge_number)) begin
      if (window.mode !== done_at[edge_number].mode) fail("done mode");
      if (window.gen !== done_at[edge_number].gen) fail("done generation");
      if (window.cfg !== done_at[edge_number].cfg) fail("done configuration");
      done_at.delete(edge_number);
    end
    if (ended_known && (window.mode !== ended_expect.mode || window.gen !== ended_expect.gen ||
                        window.cfg !== ended_expect.cfg)) begin
      fail("ended window description not held");
    end
    if (decide_at.exists(edge_number)) decide_at.delete(edge_number);
    if (start_at.exists(edge_number)) start_at.delete(edge_number);
    if (restart_at.exists(edge_number)) restart_at.delete(edge_number);

    // Committed state, as the snapshot reads it and as the last decision left it
    for (int l = 0; l < LANES; l++) begin
      for (int lag = 0; lag < LAGS; lag++) begin
        if (longint'(snapshot.msd[l][lag]) != committed[l][lag]) begin
          fail($sformatf(
               "committed C_%0d of lane %0d: %0d, expected %0d",
               lag + 1,
               l,
               snapshot.msd[l][lag],
               committed[l][lag]
               ));
        end
        if (longint'(state.msd[l][lag]) != held[l][lag]) begin
          fail($sformatf(
               "held C_%0d of lane %0d: %0d, expected %0d",
               lag + 1,
               l,
               state.msd[l][lag],
               held[l][lag]
               ));
        end
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (int'(state.count[g]) != count_committed[g]) begin
        fail(
            $sformatf(
            "committed count of group %0d: %0d, expected %0d", g, state.count[g], count_committed[g]
            ));
      end
      if (state.valid[g] !== valid_flag[g]) fail($sformatf("valid flag of group %0d", g));
      if (snapshot.count[g] !== state.count[g] || snapshot.valid[g] !== state.valid[g]) begin
        fail("snapshot count or valid flag");
      end
    end

    // Per-slot terms of slot t on their way to the mean and power estimators
    t = edge_number - TERMS_EDGE;
    if (terms.update !== (t >= 0)) fail("terms update");
    if (t >= 0) begin
      slot_t cur;
      cur = slot_at(t);
      if (terms.restart !== cur.restart) fail("terms restart");
      if (terms.mode !== cur.mode) fail("terms mode");
      for (int g = 0; g < GROUPS; g++) begin
        if (terms.eligible[g] !== eligible(t, g)) begin
          fail($sformatf("eligible of group %0d in slot %0d", g, t));
        end
      end
      if (beta_known && terms.beta_k != latched_beta) fail("terms beta_k");
      for (int l = 0; l < LANES; l++) begin
        if (terms.z[l] !== cur.z[l]) fail("terms z");
        if (longint'(terms.zz[l]) != square(longint'(cur.z[l]))) fail("terms zz");
      end
    end

    // Window sums
    for (int g = 0; g < GROUPS; g++) begin
      if (longint'(sums.group[g].sum_c1) != group_out.sum_c1[g]) begin
        fail($sformatf(
             "group %0d sum C1 at edge %0d: %0d, expected %0d",
             g,
             edge_number,
             sums.group[g].sum_c1,
             group_out.sum_c1[g]
             ));
      end
      if (longint'(sums.group[g].sum_c2) != group_out.sum_c2[g]) fail("group sum C2");
      if (longint'(sums.group[g].sum_p) != group_out.sum_p[g]) fail("group sum P");
      if (longint'(sums.group[g].clips) != group_out.clips[g]) fail("group clip count");
    end
    for (int l = 0; l < LANES; l++) begin
      if (longint'($signed(sums.sum_z[l])) != lane_out.sum_z[l]) begin
        fail($sformatf(
             "lane %0d sum of z at edge %0d: %0d, expected %0d",
             l,
             edge_number,
             sums.sum_z[l],
             lane_out.sum_z[l]
             ));
      end
      if (longint'(sums.sum_zz[l]) != lane_out.sum_zz[l]) fail("lane sum of z^2");
    end
  endtask

  // STIMULUS
  function automatic sample_t sample_value(input longint n, input int lane);
    real    phase;
    longint t;
    int     k;
    k = group_size(gen_mode);
    t = n * k + lane % k;
    case (style)
      STYLE_UNIFORM: return sample_t'($urandom);
      STYLE_SMALL: return sample_t'($signed($urandom_range(0, 600)) - 300);
      STYLE_ALTERNATE: return t % 2 == 0 ? sample_t'(16'sh7fff) : sample_t'(-16'sh8000);
      STYLE_TONE: begin
        phase = 2.0 * 3.141592653589793 * tone_freq * real'(t);
        return sample_t'($rtoi(tone_amp * $cos(phase)));
      end
      default: return $urandom_range(0, 1) ? sample_t'(16'sh7fff) : sample_t'(-16'sh8000);
    endcase
  endfunction

  function automatic slot_t make_slot(input longint n);
    slot_t s;
    s = '0;
    if (s4_test || block_test) begin
      s.valid = 1'b1;
      s.mode  = gen_mode;
      for (int l = 0; l < LANES; l++) s.z[l] = sample_value(n, l);
      if (clip_test) begin
        s.clip[$urandom_range(0, HALF_LANES-1)] = 1'b1;
        s.clip[$urandom_range(HALF_LANES, LANES-1)] = 1'b1;
      end
      return s;
    end

    if (style_left == 0) begin
      style      = style_e'($urandom_range(0, 4));
      style_left = $urandom_range(200, 3000);
      tone_freq  = real'($urandom_range(1, 500)) / 1000.0;
      tone_amp   = real'($urandom_range(100, 32767));
    end
    style_left--;

    s.restart = n == planned_restart || real'($urandom_range(0, 99999)) < p_restart * 1.0e5;
    if (s.restart) begin
      gen_gen++;
      if ($urandom_range(0, 1)) gen_mode = mode_e'(!gen_mode);
    end else if ($urandom_range(0, 4999) == 0) begin
      gen_gen++;
    end
    s.mode  = gen_mode;
    s.gen   = gen_gen;
    s.valid = real'($urandom_range(0, 99999)) >= p_invalid * 1.0e5;
    if (s.valid) begin
      for (int l = 0; l < LANES; l++) s.z[l] = sample_value(n, l);
      if (clip_burst > 0) begin
        clip_burst--;
        s.clip[$urandom_range(0, LANES-1)] = 1'b1;
      end else if (real'($urandom_range(0, 99999)) < p_clip * 1.0e5) begin
        s.clip[$urandom_range(0, LANES-1)] = 1'b1;
        if ($urandom_range(0, 9) == 0) clip_burst = $urandom_range(1, 20);
      end
      for (int g = 0; g < GROUPS; g++) begin
        s.disc[g] = real'($urandom_range(0, 99999)) < p_disc * 1.0e5;
      end
    end
    return s;
  endfunction

  task automatic drive_next(input longint edge_number);
    longint t;
    t = edge_number + 1 - TAP_EDGE;

    // Tap: slot t is sampled at edge t + 15
    if (t >= 0) begin
      slot_t s;
      if (t != generated) $fatal(1, "slot order");
      s = make_slot(t);
      ring[t%RING] = s;
      generated++;
      tap.meta.valid = s.valid;
      tap.meta.sync = 1'b0;
      tap.meta.ctrl = '{
          restart: s.restart,
          gen: s.gen,
          unsettled: 1'b0,
          mode: s.mode,
          bank: '0
      };
      tap.disc = s.disc;
      tap.clip = s.clip;
      tap.data = s.z;
    end else begin
      tap = '0;
    end

    // Configuration changes under traffic
    if (!s4_test && !block_test && $urandom_range(0, 299) == 0) begin
      cfg.window_log2 = 5'($urandom_range(WINDOW_LOG2_MIN, WINDOW_LOG2_MIN + 1));
      cfg.beta_k = 5'($urandom_range(BETA_K_MIN, BETA_K_MAX));
      cfg.block_log2 = 5'($urandom_range(BLOCK_LOG2_MIN, BLOCK_LOG2_MAX));
      cfg.sigma2 = $urandom;
      cfg.power = $urandom;
    end

    // Sequencer controls
    ctrl.clear = '0;
    if (!s4_test && !block_test) begin
      if (real'($urandom_range(0, 99999)) < p_clear * 1.0e5) ctrl.clear = 2'($urandom_range(1, 3));
      // a clear in the last cycle before a window start
      if (start_at.exists(edge_number + 1) && $urandom_range(0, 3) == 0) begin
        ctrl.clear = 2'($urandom_range(1, 3));
      end
    end

    // Decision in the cycle before edge E + 48. A change of MSD mode comes with a clear of the
    // group, as the sequencer starts a pass or tracking.
    decision = '0;
    if (decide_at.exists(edge_number + 1)) begin
      decision.decide = 1'b1;
      decision.pass   = decide_at[edge_number+1].pass;
    end
    if (decide_at.exists(edge_number) && !s4_test && !block_test && $urandom_range(0, 3) == 0) begin
      logic [GROUPS-1:0] flip;
      flip = 2'($urandom_range(1, 3));
      ctrl.acquire = ctrl.acquire ^ flip;
      ctrl.clear = ctrl.clear | flip;
    end

    // Tracking starts and stops, also in the cycles on either side of edge S + 16, where the bank
    // mode of the window is set
    if (!s4_test && !block_test) begin
      if (decide_at.exists(edge_number) && $urandom_range(0, 5) == 0) begin
        ctrl.track = ctrl.track ^ 2'($urandom_range(1, 3));
      end
      if (start_at.exists(edge_number) && $urandom_range(0, 7) == 0) begin
        ctrl.track = ctrl.track ^ 2'($urandom_range(1, 3));
        edge_track_changes++;
      end
      if (start_at.exists(edge_number + 1) && $urandom_range(0, 7) == 0) begin
        ctrl.track = ctrl.track ^ 2'($urandom_range(1, 3));
        edge_track_changes++;
      end
      if (real'($urandom_range(0, 99999)) < p_track * 1.0e5) begin
        ctrl.track = ctrl.track ^ 2'($urandom_range(1, 3));
      end
    end

    drv_cfg      = cfg;
    drv_ctrl     = ctrl;
    drv_decision = decision;
  endtask

  // RUN
  initial begin
    longint edges;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));

    s4_test     = test_name == "s4" || test_name == "s4_tone";
    clip_test   = test_name == "clip_full";
    window_test = test_name == "window" || test_name == "window_full";
    block_test  = test_name == "block_full" || test_name == "window_full" || clip_test;
    p_restart   = 0.0003;
    p_invalid   = 0.05;
    p_clip      = 0.004;
    p_disc      = 0.02;
    p_clear     = 0.002;
    p_track     = 0.0002;
    slots       = 200000;
    gen_mode    = MODE_SINGLE;
    if (test_name == "dual") gen_mode = MODE_DUAL;
    if (test_name == "busy") begin
      p_restart = 0.003;
      p_clip    = 0.02;
      p_clear   = 0.02;
    end

    cfg = '0;
    cfg.window_log2 = 5'(WINDOW_LOG2_MIN);
    cfg.beta_k = 5'd8;
    cfg.block_log2 = 5'd13;
    ctrl = '0;
    if (test_name == "window") begin
      // Window mode in both groups from the start, decisions passing and failing at random
      gen_mode = MODE_DUAL;
      ctrl.track = 2'b11;
      p_restart = 0.0001;
      p_track = 0.0;
    end

    if (s4_test) begin
      // Recursive mode at k = 20 with a full-scale input, far past the point where a
      // 20-fraction-bit accumulator wrapped
      style = test_name == "s4" ? STYLE_ALTERNATE : STYLE_TONE;
      tone_freq = 0.24;
      tone_amp = 32767.0;
      cfg.beta_k = 5'(BETA_K_MAX);
      cfg.window_log2 = 5'(WINDOW_LOG2_MAX);
      gen_mode = MODE_DUAL;
      slots = 1100000;
    end
    if (block_test) begin
      // Block mode at the largest N with the largest difference on every pair. In window mode the
      // sum runs over the whole window of 2^16 slots, which comes closest to 2^48.
      style = STYLE_ALTERNATE;
      cfg.block_log2 = 5'(BLOCK_LOG2_MAX);
      cfg.window_log2 = 5'(WINDOW_LOG2_MAX);
      ctrl.acquire = 2'b11;
      ctrl.track = test_name == "window_full" ? 2'b11 : 2'b00;
      cfg.recursive = 1'b0;
      gen_mode = clip_test ? MODE_DUAL : MODE_SINGLE;
      slots = 3 * (1 << WINDOW_LOG2_MAX);
    end
    void'($value$plusargs("slots=%d", slots));

    tap             = '0;
    decision        = '0;
    drv_cfg         = cfg;
    drv_ctrl        = ctrl;
    drv_decision    = decision;
    planned_restart = -1;
    lane_out_edge   = -1;
    ended_edge      = -1;
    running         = empty_sums();
    lane_out        = empty_sums();
    group_out       = empty_sums();
    group_out_edge  = -1;
    for (int l = 0; l < LANES; l++) begin
      for (int lag = 0; lag < LAGS; lag++) begin
        live[l][lag] = 0;
        committed[l][lag] = 0;
        held[l][lag] = 0;
      end
    end
    for (int index = 0; index < RING; index++) bound_clear[index] = '0;
    tap_rec.latched = 1'b0;
    tap_rec.cfg = '0;
    tap_rec.block = '0;
    tap_rec.window = '0;
    term_rec = tap_rec;
    acc_rec = tap_rec;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    edges = slots + TAKE_EDGE + 64;
    for (longint edge_number = 0; edge_number < edges; edge_number++) begin
      @(posedge clk);
      #1;
      model_edge(edge_number);
      // Drive the next cycle, then check this edge
      drive_next(edge_number);
      #1;
      check_outputs(edge_number);
    end

    $display(
        "tic_msd_tb %s seed %0d lanes %0d: %0d slots, %0d windows, %0d restarts, %0d group updates",
        test_name, seed, LANES, slots, windows_done, restarts_seen, eligible_updates);
    $display("largest model accumulator %0d (2^48 = %0d), %0.4f of the range", max_acc, ACC_LIMIT,
             real'(max_acc) / real'(ACC_LIMIT));
    $display(
        "block slots past N %0d, rounded %0d, commits %0d, restores %0d, clears %0d (%0d late)",
        block_full_slots, rounded_updates, commits, restores, clears, late_clears);
    $display("window mode: %0d clears, %0d group updates, %0d commits, %0d restores (%0d nonzero)",
             window_clears, window_updates, window_commits, window_restores,
             window_nonzero_restores);
    $display("track changes beside edge S + 16: %0d", edge_track_changes);
    if (windows_done == 0 || (eligible_updates == 0 && !clip_test)) begin
      fail("the run exercised no window");
    end
    if (window_test && (window_clears == 0 || window_updates == 0 || window_commits == 0)) begin
      fail("the run exercised no window-mode window");
    end
    if (test_name == "window" && window_nonzero_restores == 0) begin
      fail("no failed window-mode window dropped a sum");
    end
    if (errors == 0) $display("PASS %0d cycles checked", checks);
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
