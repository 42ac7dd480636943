// CALIBRATION PLANE REGISTER MAP
localparam int ADDR_EST_CTRL = 'h1000;
localparam int ADDR_EST_WINDOW = 'h1004;
localparam int ADDR_EST_SIGMA2 = 'h1008;
localparam int ADDR_QUAL_BW_LO = 'h100C;
localparam int ADDR_QUAL_BW_HI = 'h1010;
localparam int ADDR_QUAL_LAG = 'h1014;
localparam int ADDR_QUAL_POWER = 'h1018;
localparam int ADDR_QUAL_CLIP = 'h101C;
localparam int ADDR_QUAL_VAR = 'h1020;
localparam int ADDR_QUAL_SPREAD = 'h1024;
localparam int ADDR_QUAL_STATUS = 'h1028;
localparam int ADDR_QUAL_COUNT = 'h102C;
localparam int ADDR_TRACK_GAIN = 'h1030;
localparam int ADDR_OG_GAIN = 'h1034;
localparam int ADDR_ACQ_PASSES = 'h1038;
localparam int ADDR_ACQ_SETTLED = 'h103C;
localparam int ADDR_TRIM_THRESHOLD = 'h1040;
localparam int ADDR_LEARN_PERIOD = 'h1044;
localparam int ADDR_LEARN_SHIFT = 'h1048;
localparam int ADDR_EST_STATUS = 'h104C;
localparam int ADDR_OG_COUNT = 'h1050;
localparam int ADDR_SNAPSHOT = 'h1100;
localparam int BASE_ACQ_EST = 'h1200;
localparam int BASE_WEIGHT_SINGLE = 'h1300;
localparam int BASE_WEIGHT_DUAL = 'h1320;
localparam int BASE_FILTER_SINGLE = 'h1340;
localparam int BASE_FILTER_DUAL = 'h1350;
localparam int BASE_SNAP = 'h2000;
localparam int BASE_CAPTURE = 'h4000;

localparam int ERR_CAPTURE_REFUSED = 4;
localparam int ERR_AUTO_DROPPED = 5;
localparam int IRQ_BIT_QUAL_LOSS0 = 0;
localparam int IRQ_BIT_EST_RANGE = 2;
localparam int IRQ_BIT_TRIM_RAIL = 3;
localparam int IRQ_BIT_CAPTURE_DONE = 5;
localparam int IRQ_BIT_ACQ_DONE = 7;

// Window schedule, edges after the last slot E of a window
localparam longint TAP_DELAY = 16;  // slot n is taken into the plane at edge n + 16
localparam longint ESTIMATOR_EDGE = 48;  // the estimators take slot n at edge n + 48
localparam longint DECIDE_EDGE = 48;
localparam longint WRITE_EDGE = 160;
localparam longint EVENT_EDGE = WRITE_EDGE + 3 * longint'(M);
localparam longint CAPTURE_FRAMES_MODEL = 256;
localparam longint CAPTURE_DONE_DELAY = 16;
localparam longint ELIGIBLE_MAX = 64'sd131072;
localparam longint ACC_LIMIT = 64'sd1 <<< 48;
localparam int TRACK_SCALE = 256;  // fraction bits of d kept by the tracker
localparam int TRACK_LATE_SHIFT = 8;  // the tracker runs late from this gain shift on
localparam int LEARN_STEP_MIN = 1510;  // a true step 20% short of the lowest register step
localparam int LEARN_STEP_MAX = 65535;
localparam int LOOP_COUNT_MAX = 65535;

typedef enum int {
  SEQ_SETTLE  = 0,
  SEQ_ACQUIRE = 1,
  SEQ_TRACK   = 2
} seq_state_e;

typedef enum int {
  PHASE_CLEAR   = 0,  // C is cleared at the next window start from clear_from on
  PHASE_COLLECT = 1,  // pass collecting, or tracking
  PHASE_LANDING = 2   // acquisition event accepted, waiting for its landing
} seq_phase_e;

typedef enum int {
  BANK_RECURSIVE = 0,
  BANK_BLOCK = 1,
  BANK_WINDOW = 2  // C and the count cleared at every window start
} bank_mode_e;

typedef enum int {
  LEARN_IDLE = 0,
  LEARN_ARMED = 1,
  LEARN_COUNTING = 2
} learn_state_e;

typedef enum int {
  EVENT_SOFTWARE = 0,
  EVENT_ACQUIRE = 1,
  EVENT_TRACK = 2
} event_kind_e;

typedef logic signed [127:0] wide_t;

// Calibration registers as written, and as a window latches them
typedef struct {
  bit enable;
  bit recursive;
  int beta_k;
  int block_log2;
  int est_ref;
  int window_log2;
  longint sigma2;
  longint bw_lo;
  longint bw_hi;
  longint lag;
  longint power;
  longint clip;
  longint var_min;
  longint spread;
  int track_init;
  int track_floor;
  int offset_shift;
  int gain_shift;
  int og_ramp;
  int acq_passes;
  int acq_settled;
  int threshold;
  int learn_period;
  int learn_shift;
  int weight[2][6];
  int filter[2][3];
} cal_regs_t;

// Calibration state of one group of one mode's context
typedef struct {
  seq_state_e state;
  seq_phase_e phase;
  longint clear_from;  // the clear waits for a window whose first slot is this or later
  int settled;
  int passes;
  int track_count;
  int learn_count;  // tracker updates since the last trend
  bit wait_clear;  // TRACK entered, no tracker update before the clear of C
  bit track_settled;  // the last tracker update used s = TRACK_FLOOR
} seq_group_t;

typedef struct {
  learn_state_e state;
  int direction;
  longint x0;
  int count;
  longint last;
  longint trend;
  longint armed_trend;  // trend before the event that armed the learner
} learner_t;

// One loop write-back through the working-set port
typedef struct {
  longint edge_count;
  int lane;
  int field;  // 0 offset, 1 gain, 2 skew
  int value;
  bit has_frac;  // a gain write-back with Pm = 0 leaves its fraction
  int frac;
  int mode;
  longint epoch;
} write_back_t;

// ARITHMETIC OF THE CALIBRATION PLANE
function automatic int bitlen(longint x);
  for (int i = 63; i >= 0; i--) if (x[i]) return i + 1;
  return 0;
endfunction

function automatic int bitlen_wide(wide_t x);
  for (int i = 127; i >= 0; i--) if (x[i]) return i + 1;
  return 0;
endfunction

function automatic longint clamp_long(longint x, longint lowest, longint highest);
  if (x < lowest) return lowest;
  if (x > highest) return highest;
  return x;
endfunction

function automatic wide_t clamp_wide(wide_t x, wide_t lowest, wide_t highest);
  if (x < lowest) return lowest;
  if (x > highest) return highest;
  return x;
endfunction

function automatic longint isqrt(longint value);
  longint root = 0;
  longint remainder = value;
  longint place = 64'sd1 <<< 62;
  while (place > remainder) place = place >>> 2;
  while (place != 0) begin
    if (remainder >= root + place) begin
      remainder -= root + place;
      root = (root >>> 1) + place;
    end else root = root >>> 1;
    place = place >>> 2;
  end
  return root;
endfunction

// Eq. (11) with beta = 2^-k, logical shifts for unsigned states
function automatic longint recursion_unsigned(longint state, longint x, int k);
  if (k <= 16) return state - (state >> k) + (x << (16 - k));
  return state - (state >> k) + ((x + (64'sd1 <<< (k - 17))) >> (k - 16));
endfunction

function automatic longint recursion_signed(longint state, longint x, int k);
  if (k <= 16) return state - (state >>> k) + (x <<< (16 - k));
  return state - (state >>> k) + ((x + (64'sd1 <<< (k - 17))) >>> (k - 16));
endfunction

function automatic longint sign_of(longint x);
  return (x > 0) ? 1 : (x < 0) ? -1 : 0;
endfunction

function automatic cal_regs_t cal_regs_reset();
  cal_regs_t r;
  r.enable = 0;
  r.recursive = 0;
  r.beta_k = 12;
  r.block_log2 = 13;
  r.est_ref = 0;
  r.window_log2 = 8;
  r.sigma2 = 0;
  r.bw_lo = 131;
  r.bw_hi = 32768;
  r.lag = 6144;
  r.power = 1024;
  r.clip = 16;
  r.var_min = 32768;
  r.spread = 16384;
  r.track_init = 1;
  r.track_floor = 12;
  r.offset_shift = 1;
  r.gain_shift = 1;
  r.og_ramp = 9;
  r.acq_passes = 3;
  r.acq_settled = 16;
  r.threshold = 3146;
  r.learn_period = 16;
  r.learn_shift = 2;
  for (int m = 0; m < 2; m++) begin
    for (int i = 0; i < 6; i++) r.weight[m][i] = (i == 0) ? 4096 : 0;
    for (int i = 0; i < 3; i++) r.filter[m][i] = (i == 0) ? 4096 : 0;
  end
  return r;
endfunction

// TAP RECORD
// The beat of one slot as the plane takes it
class tic_tap;
  longint n;
  bit valid;
  bit disc;
  int mode;
  int gen;
  bit restart;
  int z[M];
  bit clip[M];
endclass

// ESTIMATOR RECORD
// What the estimators take from one slot, after the decision of the window before it
class tic_est_slot;
  longint n;
  int mode;
  bit restart;
  bit window_start;
  bit clear[2];  // sequencer clear of the group at this window start
  bit eligible[2];
  int beta_k;
  bank_mode_e bank[2];  // MSD bank mode of the group, as its window set it
  int block_log2;
  int z[M];
  longint u[M][3];
endclass

// WINDOW RECORD
class tic_window;
  longint first;
  longint last;
  cal_regs_t cfg;
  int mode;
  int gen;
  bit ended;
  bank_mode_e bank[2];  // MSD bank mode of the group, fixed when the first slot is at the tap

  // ungated sums
  longint sum_c1[2];
  longint sum_c2[2];
  longint sum_p[2];
  longint clips[2];
  longint sum_z[M];
  longint sum_zz[M];
  longint eligible[2];

  // sums over the eligible slots of the group
  longint gated_z[M];
  longint gated_zz[M];

  // decision and what follows it
  bit decided[2];
  bit passed[2];
  bit [6:0] reasons[2];
  longint variance[M];
  bit loops_ran[2];
  bit tracker_ran[2];
  bit tracker_took[2];  // the run updated d from a window
  bit presented;  // a write-back was presented for the window, stored or dropped
  bit solved[2];
  int solve_code[M];
  longint solve_total[M];  // d + s at the read point, the base of the held pair
  longint solve_estimate[M];
  int request_skew[M];  // working set of the running mode after slot k - 1, at the request
  bit solve_range[2];
  bit solve_rail[2];
  int solve_clamps[2];
  longint read_epoch;
  bit request_acquire;
  bit request_track;
  int request_group;
  bit accept_ok;

  function new(longint first_slot, cal_regs_t regs);
    first = first_slot;
    cfg   = regs;
    last  = first_slot + (64'sd1 <<< regs.window_log2) - 1;
    ended = 0;
    for (int g = 0; g < 2; g++) begin
      sum_c1[g] = 0;
      sum_c2[g] = 0;
      sum_p[g] = 0;
      clips[g] = 0;
      eligible[g] = 0;
      decided[g] = 0;
      passed[g] = 0;
      reasons[g] = 0;
      loops_ran[g] = 0;
      tracker_ran[g] = 0;
      tracker_took[g] = 0;
      solved[g] = 0;
      solve_range[g] = 0;
      solve_rail[g] = 0;
      solve_clamps[g] = 0;
      bank[g] = BANK_RECURSIVE;
    end
    foreach (sum_z[l]) begin
      sum_z[l] = 0;
      sum_zz[l] = 0;
      gated_z[l] = 0;
      gated_zz[l] = 0;
      variance[l] = 0;
      solve_code[l] = 0;
      solve_total[l] = 0;
      solve_estimate[l] = 0;
    end
    presented = 0;
    request_acquire = 0;
    request_track = 0;
    request_group = 0;
    accept_ok = 0;
  endfunction
endclass

// QUALIFICATION
// Decides one group of a window from its ungated sums. Returns the fail reasons and fills the
// channel variances of the group.
function automatic bit [6:0] qualify(tic_window w, int group, int k_size);
  bit [6:0] fail = 0;
  int kappa = $clog2(k_size);
  int width = w.cfg.window_log2;
  wide_t window_size = wide_t'(1) <<< width;
  wide_t sc1 = wide_t'(w.sum_c1[group]);
  wide_t sc2 = wide_t'(w.sum_c2[group]);
  wide_t sp = wide_t'(w.sum_p[group]);
  wide_t sv = 0;
  wide_t total = 0;
  wide_t spread_g;
  int scale;
  wide_t sv_scaled = 0;
  wide_t sq = 0;
  wide_t sd;
  wide_t spread_bound;
  for (int c = 0; c < k_size; c++) begin
    int l = group * k_size + c;
    wide_t s1 = wide_t'(w.sum_z[l]);
    wide_t v = (window_size * wide_t'(w.sum_zz[l]) - s1 * s1) >>> (2 * width);
    w.variance[l] = longint'(v);
    sv += v;
    total += s1;
  end
  spread_g = (wide_t'(k_size) * window_size * sp - total * total) >>> (2 * width + 2 * kappa);
  if (!(sc1 * (wide_t'(1) <<< 14) >= sp * wide_t'(w.cfg.bw_lo))) fail[0] = 1;
  if (!(sc1 * (wide_t'(1) <<< 14) <= sp * wide_t'(w.cfg.bw_hi))) fail[1] = 1;
  if (!(sc2 * (wide_t'(1) <<< 12) > sc1 * wide_t'(w.cfg.lag))) fail[2] = 1;
  if (!(sp >= wide_t'(w.cfg.power) * (wide_t'(1) <<< (width + kappa)))) fail[3] = 1;
  if (!(wide_t'(w.clips[group]) < wide_t'(w.cfg.clip))) fail[4] = 1;
  if (!(sv * (wide_t'(1) <<< 16) > wide_t'(w.cfg.var_min) * wide_t'(k_size) * spread_g))
    fail[5] = 1;

  // variance spread on the variances scaled to 16 bits
  scale = bitlen_wide(sp) - width - 16;
  if (scale < 0) scale = 0;
  for (int c = 0; c < k_size; c++) begin
    wide_t v = wide_t'(w.variance[group*k_size+c]) >>> scale;
    sv_scaled += v;
    sq += v * v;
  end
  sd = wide_t'(k_size) * sq - sv_scaled * sv_scaled;
  spread_bound = wide_t'(w.cfg.spread) * wide_t'(k_size) * (spread_g >>> scale);
  if (!((sd <<< 33) <= spread_bound * spread_bound)) fail[6] = 1;
  return fail;
endfunction

// ACQUISITION SOLVER
// Eq. (9) with the noise term of eq. (13) on the committed lag-1 MSDs of one group. Returns 0 when
// B is zero. estimate[c] is s of channel c, clamps counts the negative differences.
function automatic bit solve_group(longint c1[], int k_size, int ref_channel, longint noise,
                                   output longint estimate[], output int clamps);
  longint root[];
  longint b_sum = 0;
  root = new[k_size];
  estimate = new[k_size];
  clamps = 0;
  for (int c = 0; c < k_size; c++) begin
    longint v = c1[c] - noise;
    if (v < 0) begin
      v = 0;
      clamps++;
    end
    root[c] = isqrt(v);
    b_sum += root[c];
  end
  if (b_sum == 0) return 0;
  for (int m = 0; m < k_size; m++) begin
    int j = (m - ref_channel + k_size) % k_size;
    longint q = 0;
    for (int i = 1; i <= j; i++) q += root[(ref_channel+i)%k_size];
    estimate[m] = (longint'(k_size) * q * 64'sd1048576 + b_sum / 2) / b_sum -
        longint'(j) * 64'sd1048576;
  end
  return 1;
endfunction

// TRACKER
// Normalized errors y(m) of one group from its committed window sums. c[L-1][c], p[c] are the
// group's channels in order, p being W2. Returns 0 when SP or SC_1 is zero.
function automatic bit track_measure(longint c[3][], longint p[], int k_size, int weight[6],
                                     output wide_t y[]);
  wide_t sc[3];
  wide_t sp = 0;
  wide_t k_ratio[3];
  wide_t deviation[3][];
  wide_t err[];
  int sh;
  int sh1;
  err = new[k_size];
  y   = new[k_size];
  for (int lag = 0; lag < 3; lag++) begin
    sc[lag] = 0;
    for (int ch = 0; ch < k_size; ch++) sc[lag] += wide_t'(c[lag][ch]);
  end
  for (int ch = 0; ch < k_size; ch++) sp += wide_t'(p[ch]);
  if (sp == 0 || sc[0] == 0) return 0;

  // normalized deviations
  sh = bitlen_wide(sp) - 32;
  if (sh < 0) sh = 0;
  for (int lag = 0; lag < 3; lag++) begin
    k_ratio[lag] = ((sc[lag] >>> sh) <<< 17) / (sp >>> sh);
    if (k_ratio[lag] > (wide_t'(1) <<< 26) - 1) k_ratio[lag] = (wide_t'(1) <<< 26) - 1;
    deviation[lag] = new[k_size];
    for (int ch = 0; ch < k_size; ch++) begin
      wide_t pair = wide_t'(p[ch]) + wide_t'(p[(ch-lag-1+k_size)%k_size]);
      deviation[lag][ch] = wide_t'(c[lag][ch]) - ((k_ratio[lag] * pair) >>> 18);
    end
  end

  // error per channel, normalized by the group mean of C_1
  sh1 = bitlen_wide(sc[0]) - 32;
  if (sh1 < 0) sh1 = 0;
  for (int m = 0; m < k_size; m++) begin
    wide_t sum = 0;
    wide_t magnitude;
    wide_t den = sc[0] >>> sh1;
    for (int lag = 0; lag < 3; lag++)
    for (int j = 0; j < 2; j++) begin
      int left = (m - j + 2 * k_size) % k_size;
      int right = (m + lag + 1 + j) % k_size;
      sum += wide_t'(weight[2*lag+j]) * (deviation[lag][left] - deviation[lag][right]);
    end
    err[m] = sum >>> 12;
    magnitude = ((err[m] < 0) ? -err[m] : err[m]) >>> sh1;
    if (magnitude * wide_t'(k_size) >= den * 32) y[m] = (wide_t'(1) <<< 25) - 1;
    else y[m] = (magnitude * wide_t'(k_size) * (wide_t'(1) <<< 20)) / den;
    if (err[m] < 0) y[m] = -y[m];
  end
  return 1;
endfunction

// Ring solve, ring filter and update of one group from y(m), with skew and frac the read-point
// values
function automatic void track_apply(wide_t y[], int k_size, int filter[3], int shift, int skew[],
                                    int frac[], output int skew_next[], output int frac_next[]);
  int kappa = $clog2(k_size);
  wide_t s1[];
  wide_t s2[];
  wide_t r[];
  wide_t v[];
  wide_t x_sum = 0;
  wide_t leak;
  skew_next = new[k_size];
  frac_next = new[k_size];
  s1 = new[k_size];
  s2 = new[k_size];
  r = new[k_size];
  v = new[k_size];

  // ring solve, two cyclic prefix sums less their means
  begin
    wide_t total = 0;
    wide_t run = 0;
    foreach (y[m]) total += y[m];
    foreach (y[m]) begin
      run += y[m] - (total >>> kappa);
      s1[m] = run;
    end
    total = 0;
    foreach (s1[m]) total += s1[m];
    foreach (s1[m]) s1[m] = s1[m] - (total >>> kappa);
    run = 0;
    foreach (s1[m]) begin
      run += s1[m];
      s2[m] = run;
    end
    total = 0;
    foreach (s2[m]) total += s2[m];
    foreach (s2[m]) s2[m] = s2[m] - (total >>> kappa);
    foreach (r[m]) r[m] = -s2[(m-1+k_size)%k_size];
    foreach (v[m])
    v[m] = (wide_t'(filter[0]) * r[m] +
            wide_t'(filter[1]) * (r[(m-1+k_size)%k_size] + r[(m+1)%k_size]) +
            wide_t'(filter[2]) * (r[(m-2+2*k_size)%k_size] + r[(m+2)%k_size])) >>> 12;
  end

  // integration with leakage and anti-windup
  for (int m = 0; m < k_size; m++) x_sum += wide_t'(skew[m]) * TRACK_SCALE + wide_t'(frac[m]);
  leak = x_sum >>> (kappa + 4);
  for (int m = 0; m < k_size; m++) begin
    wide_t x = wide_t'(skew[m]) * TRACK_SCALE + wide_t'(frac[m]);
    wide_t dx = ((v[m] <<< 8) >>> shift) - leak;
    wide_t limit = wide_t'(SKEW_LIMIT) * TRACK_SCALE;
    if ((skew[m] == SKEW_LIMIT && dx > 0) || (skew[m] == -SKEW_LIMIT && dx < 0)) dx = 0;
    x = clamp_wide(x + dx, -limit, limit);
    skew_next[m] = int'(x >>> 8);
    frac_next[m] = int'(x & 255);
  end
endfunction
