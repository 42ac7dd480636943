// CALIBRATION TARGETS

// Integer square root, floor
function automatic longint cal_isqrt(longint value);
  longint root;
  if (value <= 0) return 0;
  root = longint'($sqrt(real'(value)));
  while (root > 0 && root * root > value) root--;
  while ((root + 1) * (root + 1) <= value) root++;
  return root;
endfunction

function automatic int cal_leading_one(longint value);
  for (int b = 62; b >= 0; b--) if (value[b]) return b;
  return -1;
endfunction

function automatic longint cal_clamp(longint value, longint low, longint high);
  if (value < low) return low;
  if (value > high) return high;
  return value;
endfunction

// Eq. (11) with beta = 2^-k in the specification's fixed-point form
function automatic longint cal_recurse(longint state, longint sample, int k);
  if (k <= 16) return state - (state >>> k) + (sample <<< (16 - k));
  return state - (state >>> k) + ((sample + (longint'(1) <<< (k - 17))) >>> (k - 16));
endfunction

// Acquisition pass of one group, eq. (9) with the noise term of eq. (13), in the integer form of
// the specification. msd holds the committed lag-1 MSDs of the group's K channels.
function automatic bit cal_solve(input longint msd[$], input int ref_channel, input longint sigma2,
                                 input int block_log2, input bit recursive,
                                 output longint estimate[$], output int clamps);
  int k = msd.size();
  longint root[$];
  longint total = 0;
  longint noise = 2 * sigma2 * (longint'(1) <<< (recursive ? 16 : block_log2));
  clamps = 0;
  estimate.delete();
  foreach (msd[c]) begin
    longint v = msd[c] - noise;
    if (v < 0) begin
      v = 0;
      clamps++;
    end
    root.push_back(cal_isqrt(v));
    total += root[c];
  end
  if (total == 0) return 0;
  for (int m = 0; m < k; m++) begin
    int j = (m - ref_channel + k) % k;
    longint partial = 0;
    for (int i = 1; i <= j; i++) partial += root[(ref_channel+i)%k];
    estimate.push_back(
        (longint'(k) * partial * (longint'(1) <<< 20) + total / 2) / total -
                         longint'(j) * (longint'(1) <<< 20));
  end
  return 1;
endfunction

// TAP MODEL

// State of the calibration plane after the decision of one window
class tic_window_record;
  int index;
  longint first_slot;
  longint last_slot;
  bit pass[GROUPS];
  bit [6:0] reasons[GROUPS];
  int qual_count[GROUPS];
  bit loss[GROUPS];
  bit valid[GROUPS];
  longint count[GROUPS];
  int state[GROUPS];
  int passes[GROUPS];
  bit loops_ran[GROUPS];
  int loop_count[GROUPS];  // loop runs before this window's
  longint eligible[GROUPS];
  longint gated_z[LANES];
  longint gated_zz[LANES];
  bit pass_complete[GROUPS];
  longint msd[LANES][3];
  longint power[LANES];
  longint mean[LANES];
  longint variance[LANES];
endclass

// Windows, qualification, eligibility, the estimator recursions and the acquisition sequence of
// the calibration plane, computed from the output stream after a restart slot. The landing of an
// acquisition event is taken from the trim strobe, which the stream does not show. The front end
// and the registers must not change while it runs, apart from what the sequence itself does.
class tic_tap_model extends tic_pin_listener;
  localparam longint CountMax = longint'(1) << 17;

  // Configuration as written before the restart slot
  longint slot0_edge;
  int channels;
  int kappa;
  int groups;
  int window_log2;
  int beta_k;
  int block_log2;
  bit recursive;
  int bw_lo;
  int bw_hi;
  int lag;
  longint power_floor;
  int clip_limit;
  int var_min;
  int spread;
  int acq_settled;
  int acq_passes;
  int settle;
  bit enable;

  bit running;
  longint restart_slot;
  tic_window_record records[$];
  int state[GROUPS];
  int passes[GROUPS];

  local bit beat_valid[longint];
  local logic [TDATA_W-1:0] beat_data[longint];
  local logic [TUSER_W-1:0] beat_user[longint];
  local longint next_slot;
  local longint window_start;
  local int window_index;

  // Estimator state per logical lane, live and committed
  local longint msd_live[LANES][3];
  local longint msd_kept[LANES][3];
  local longint power_live[LANES];
  local longint power_kept[LANES];
  local longint mean_live[LANES];
  local longint mean_kept[LANES];
  local longint count_live[GROUPS];
  local longint count_kept[GROUPS];
  local bit kept_valid[GROUPS];

  // Ungated window sums
  local bit signed [127:0] sum_c1[GROUPS];
  local bit signed [127:0] sum_c2[GROUPS];
  local bit signed [127:0] sum_p[GROUPS];
  local bit signed [127:0] sum_z[LANES];
  local bit signed [127:0] sum_zz[LANES];
  local int clips[GROUPS];

  // Window sums over eligible slots
  local longint eligible_slots[GROUPS];
  local longint gated_z[LANES];
  local longint gated_zz[LANES];
  local int loop_count[GROUPS];

  // Sequence
  local int settled[GROUPS];
  local bit block[GROUPS];
  local bit summing[GROUPS];  // window mode of the MSD bank in TRACK
  local bit pass_active[GROUPS];
  local bit clear_armed[GROUPS];
  local longint clear_after[GROUPS];
  local bit next_block[GROUPS];
  local bit awaiting_landing[GROUPS];
  local bit landing_known[GROUPS];
  local longint landing_slot[GROUPS];
  local int qual_count[GROUPS];
  local bit decided[GROUPS];
  local bit last_pass[GROUPS];

  function new();
    running = 0;
    window_log2 = 8;
    beta_k = 12;
    block_log2 = 13;
    recursive = 0;
    bw_lo = 131;
    bw_hi = 32768;
    lag = 6144;
    power_floor = 1024;
    clip_limit = 16;
    var_min = 32768;
    spread = 16384;
    acq_settled = 16;
    acq_passes = 3;
    settle = 4;
    enable = 1;
  endfunction

  function void start(longint slot, bit dual);
    groups = dual ? 2 : 1;
    channels = dual ? LANES / 2 : LANES;
    kappa = $clog2(channels);
    restart_slot = slot;
    next_slot = slot;
    window_start = slot;
    window_index = 0;
    records.delete();
    beat_valid.delete();
    beat_data.delete();
    beat_user.delete();
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < 3; i++) begin
        msd_live[l][i] = 0;
        msd_kept[l][i] = 0;
      end
      power_live[l] = 0;
      power_kept[l] = 0;
      mean_live[l]  = 0;
      mean_kept[l]  = 0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      count_live[g] = 0;
      count_kept[g] = 0;
      kept_valid[g] = 0;
      state[g] = 0;
      passes[g] = 0;
      settled[g] = 0;
      block[g] = 0;
      summing[g] = 0;
      pass_active[g] = 0;
      clear_armed[g] = 0;
      awaiting_landing[g] = 0;
      landing_known[g] = 0;
      qual_count[g] = 0;
      decided[g] = 0;
      last_pass[g] = 0;
      loop_count[g] = 0;
    end
    clear_sums();
    running = 1;
  endfunction

  virtual function void observe(pin_sample_t sample);
    longint slot;
    if (!running || sample.rst_ni !== 1'b1) return;
    if (sample.trim_update === 1'b1) begin
      for (int g = 0; g < groups; g++) begin
        if (awaiting_landing[g] && !landing_known[g]) begin
          landing_known[g] = 1;
          landing_slot[g]  = sample.edge_count - slot0_edge + longint'(settle);
        end
      end
    end
    slot = sample.edge_count - slot0_edge - longint'(LATENCY);
    if (slot < restart_slot - 1) return;
    beat_valid[slot] = sample.tvalid === 1'b1;
    beat_data[slot]  = (sample.tvalid === 1'b1) ? sample.tdata : '0;
    beat_user[slot]  = (sample.tvalid === 1'b1) ? sample.tuser : '0;
    while (next_slot < slot) begin
      process(next_slot);
      if (beat_valid.exists(next_slot - 2)) begin
        beat_valid.delete(next_slot - 2);
        beat_data.delete(next_slot - 2);
        beat_user.delete(next_slot - 2);
      end
      next_slot++;
    end
  endfunction

  function tic_window_record record_of(int index);
    if (index < 0 || index >= records.size()) return null;
    return records[index];
  endfunction

  local function longint lane_value(logic [TDATA_W-1:0] data, int l);
    return longint'($signed(data[l*SAMPLE_W+:SAMPLE_W]));
  endfunction

  local function bit group_clipped(longint slot, int g);
    if (!beat_user.exists(slot)) return 0;
    for (int c = 0; c < channels; c++) if (beat_user[slot][g*channels+c]) return 1;
    return 0;
  endfunction

  local function void clear_sums();
    for (int g = 0; g < GROUPS; g++) begin
      sum_c1[g] = 0;
      sum_c2[g] = 0;
      sum_p[g] = 0;
      clips[g] = 0;
      eligible_slots[g] = 0;
    end
    for (int l = 0; l < LANES; l++) begin
      sum_z[l] = 0;
      sum_zz[l] = 0;
      gated_z[l] = 0;
      gated_zz[l] = 0;
    end
  endfunction

  local function void clear_group(int g, bit block_mode);
    for (int c = 0; c < channels; c++) begin
      for (int i = 0; i < 3; i++) begin
        msd_live[g*channels+c][i] = 0;
        msd_kept[g*channels+c][i] = 0;
      end
    end
    count_live[g] = 0;
    count_kept[g] = 0;
    block[g] = block_mode;
  endfunction

  local function void process(longint n);
    logic [TDATA_W-1:0] data = beat_data[n];
    logic [TDATA_W-1:0] earlier = beat_data.exists(n - 1) ? beat_data[n-1] : '0;
    longint blocks = longint'(1) << block_log2;

    // Landing of an acquisition event
    for (int g = 0; g < groups; g++) begin
      if (awaiting_landing[g] && landing_known[g] && n == landing_slot[g]) begin
        awaiting_landing[g] = 0;
        landing_known[g] = 0;
        passes[g]++;
        pass_active[g] = 0;
        if (passes[g] >= acq_passes) begin
          state[g] = 2;
          next_block[g] = 0;
        end else next_block[g] = !recursive;
        clear_armed[g] = 1;
        clear_after[g] = n;
      end
    end

    // Sample terms, sums and estimators
    for (int g = 0; g < groups; g++) begin
      bit eligible;
      eligible = beat_valid[n] && !beat_user[n][LANES+g] && !group_clipped(n - 1, g) &&
          !group_clipped(n, g) && !group_clipped(n + 1, g);
      if (group_clipped(n, g)) clips[g]++;
      for (int c = 0; c < channels; c++) begin
        int l = g * channels + c;
        longint value = lane_value(data, l);
        longint square = value * value;
        longint term[3];
        for (int i = 0; i < 3; i++) begin
          int distance = i + 1;
          longint other;
          other = (c >= distance) ? lane_value(data, l - distance) :
              lane_value(earlier, l - distance + channels);
          term[i] = (value - other) * (value - other);
        end
        sum_c1[g] += 128'(term[0]);
        sum_c2[g] += 128'(term[1]);
        sum_p[g] += 128'(square);
        sum_z[l] += 128'(value);
        sum_zz[l] += 128'(square);
        if (eligible) begin
          gated_z[l] += value;
          gated_zz[l] += square;
          for (int i = 0; i < 3; i++) begin
            if (summing[g]) msd_live[l][i] += term[i];
            else if (!block[g]) msd_live[l][i] = cal_recurse(msd_live[l][i], term[i], beta_k);
            else if (count_live[g] < blocks) msd_live[l][i] += term[i];
          end
          power_live[l] = cal_recurse(power_live[l], square, beta_k);
          mean_live[l]  = cal_recurse(mean_live[l], value, beta_k);
        end
      end
      if (eligible && count_live[g] < CountMax) count_live[g]++;
      if (eligible) eligible_slots[g]++;
    end

    // Window end. The decision takes the state after slot n, and a sequencer clear for the next
    // window follows it before the estimators take slot n + 1.
    if (n == window_start + (longint'(1) << window_log2) - 1) begin
      tic_window_record record = decide(n);
      for (int g = 0; g < groups; g++) begin
        if (clear_armed[g] && n + 1 > clear_after[g]) begin
          clear_armed[g] = 0;
          clear_group(g, next_block[g]);
          pass_active[g] = state[g] == 1;
        end
        summing[g] = state[g] == 2;
        if (summing[g]) clear_group(g, 0);
      end
      keep_state(record);
      window_start = n + 1;
      window_index++;
      clear_sums();
    end
  endfunction

  local function tic_window_record decide(longint last);
    tic_window_record record = new();
    longint window = longint'(1) << window_log2;
    longint blocks = longint'(1) << block_log2;
    bit signed [127:0] variance[LANES];
    record.index = window_index;
    record.first_slot = window_start;
    record.last_slot = last;

    for (int l = 0; l < LANES; l++) begin
      record.gated_z[l] = gated_z[l];
      record.gated_zz[l] = gated_zz[l];
      variance[l] = (l < groups * channels) ?
            (128'(window) * sum_zz[l] - sum_z[l] * sum_z[l]) >>> (2 * window_log2) : 0;
      record.variance[l] = longint'(variance[l]);
    end

    for (int g = 0; g < GROUPS; g++) begin
      record.pass[g] = 0;
      record.reasons[g] = '0;
      record.loss[g] = 0;
      record.loops_ran[g] = 0;
      record.pass_complete[g] = 0;
      record.loop_count[g] = loop_count[g];
      record.eligible[g] = eligible_slots[g];
      if (g >= groups) continue;
      begin
        bit signed [127:0] total_variance = 0;
        bit signed [127:0] total_mean = 0;
        bit signed [127:0] group_variance;
        bit [6:0] reasons = '0;
        for (int c = 0; c < channels; c++) begin
          total_variance += variance[g*channels+c];
          total_mean += sum_z[g*channels+c];
        end
        group_variance = (128'(channels) * 128'(window) * sum_p[g] - total_mean * total_mean)
              >>> (2 * window_log2 + 2 * kappa);
        reasons[0] = !(sum_c1[g] * 128'(1 << 14) >= sum_p[g] * 128'(bw_lo));
        reasons[1] = !(sum_c1[g] * 128'(1 << 14) <= sum_p[g] * 128'(bw_hi));
        reasons[2] = !(sum_c2[g] * 128'(1 << 12) > sum_c1[g] * 128'(lag));
        reasons[3] = !(sum_p[g] >= 128'(power_floor) * (128'(1) << (window_log2 + kappa)));
        reasons[4] = !(clips[g] < clip_limit);
        reasons[5] = !(total_variance * 128'(1 << 16) >
                         128'(var_min) * 128'(channels) * group_variance);

        // K SD is the sum over the channels of (K V'(c) - SV')^2, so the check is taken times K
        begin
          int drop = 0;
          bit signed [127:0] scaled_total = 0;
          bit signed [127:0] squares = 0;
          bit signed [127:0] limit;
          while ((sum_p[g] >>> (window_log2 + 16 + drop)) != 0) drop++;
          for (int c = 0; c < channels; c++) scaled_total += variance[g*channels+c] >>> drop;
          for (int c = 0; c < channels; c++) begin
            bit signed [127:0] spread_term =
                128'(channels) * (variance[g*channels+c] >>> drop) - scaled_total;
            squares += spread_term * spread_term;
          end
          limit = 128'(spread) * 128'(channels) * (group_variance >>> drop);
          if (squares * (128'(1) <<< 33) > 128'(channels) * limit * limit) reasons[6] = 1;
        end
        record.reasons[g] = reasons;
        record.pass[g] = reasons == 0;
      end

      if (record.pass[g]) begin
        for (int c = 0; c < channels; c++) begin
          int l = g * channels + c;
          for (int i = 0; i < 3; i++) msd_kept[l][i] = msd_live[l][i];
          power_kept[l] = power_live[l];
          mean_kept[l]  = mean_live[l];
        end
        count_kept[g] = count_live[g];
        kept_valid[g] = 1;
        if (qual_count[g] < 65535) qual_count[g]++;
      end else begin
        for (int c = 0; c < channels; c++) begin
          int l = g * channels + c;
          for (int i = 0; i < 3; i++) msd_live[l][i] = msd_kept[l][i];
          power_live[l] = power_kept[l];
          mean_live[l]  = mean_kept[l];
        end
        count_live[g] = count_kept[g];
      end
      record.loss[g] = decided[g] && last_pass[g] && !record.pass[g];
      decided[g] = 1;
      last_pass[g] = record.pass[g];

      // Sequence
      record.loops_ran[g] = record.pass[g] && enable && eligible_slots[g] > 0;
      if (record.loops_ran[g]) begin
        if (loop_count[g] < 65535) loop_count[g]++;
        if (state[g] == 0) begin
          settled[g]++;
          if (settled[g] >= acq_settled) begin
            state[g] = 1;
            clear_armed[g] = 1;
            clear_after[g] = last + 32;
            next_block[g] = !recursive;
          end
        end else if (state[g] == 1 && pass_active[g] && !awaiting_landing[g] &&
                       count_kept[g] >= blocks) begin
          record.pass_complete[g] = 1;
          awaiting_landing[g] = 1;
          landing_known[g] = 0;
          pass_active[g] = 0;
        end
      end
    end

    return record;
  endfunction

  // Committed state and sequence as software reads them after the decision and any clear
  local function void keep_state(tic_window_record record);
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < 3; i++) record.msd[l][i] = msd_kept[l][i];
      record.power[l] = power_kept[l];
      record.mean[l]  = mean_kept[l];
    end
    for (int g = 0; g < GROUPS; g++) begin
      record.qual_count[g] = qual_count[g];
      record.valid[g] = kept_valid[g];
      record.count[g] = count_kept[g];
      record.state[g] = state[g];
      record.passes[g] = passes[g];
    end
    records.push_back(record);
  endfunction
endclass

// SLOT RECORDER

// Keeps the input pins of every slot and the output beat of every slot, keyed by slot number,
// while enabled.
class tic_slot_recorder extends tic_pin_listener;
  longint slot0_edge;
  bit enable;
  bit in_valid[longint];
  adc_t [LANES-1:0] in_sample[longint];
  logic [LANES-1:0] in_ovr[longint];
  bit in_sync[longint];
  bit out_valid[longint];
  logic [TDATA_W-1:0] out_data[longint];
  logic [TUSER_W-1:0] out_user[longint];

  function new();
    enable = 0;
  endfunction

  function void clear();
    in_valid.delete();
    in_sample.delete();
    in_ovr.delete();
    in_sync.delete();
    out_valid.delete();
    out_data.delete();
    out_user.delete();
  endfunction

  virtual function void observe(pin_sample_t sample);
    longint slot;
    if (!enable || sample.rst_ni !== 1'b1) return;
    slot = sample.edge_count - slot0_edge;
    in_valid[slot] = sample.in_valid === 1'b1;
    in_sample[slot] = sample.in_sample;
    in_ovr[slot] = sample.in_ovr;
    in_sync[slot] = sample.frame_sync === 1'b1;
    slot -= longint'(LATENCY);
    out_valid[slot] = sample.tvalid === 1'b1;
    out_data[slot]  = sample.tdata;
    out_user[slot]  = sample.tuser;
  endfunction
endclass

// TEST BASE

class tic_target_test extends tic_test;
  localparam int AddrCaptureCtrl = 'h0040;
  localparam int AddrEstCtrl = 'h1000;
  localparam int AddrEstWindow = 'h1004;
  localparam int AddrEstSigma2 = 'h1008;
  localparam int AddrQualBwLo = 'h100C;
  localparam int AddrQualBwHi = 'h1010;
  localparam int AddrQualLag = 'h1014;
  localparam int AddrQualPower = 'h1018;
  localparam int AddrQualClip = 'h101C;
  localparam int AddrQualVar = 'h1020;
  localparam int AddrQualSpread = 'h1024;
  localparam int AddrQualStatus = 'h1028;
  localparam int AddrQualCount = 'h102C;
  localparam int AddrTrackGain = 'h1030;
  localparam int AddrOgGain = 'h1034;
  localparam int AddrAcqPasses = 'h1038;
  localparam int AddrAcqSettled = 'h103C;
  localparam int AddrTrimThreshold = 'h1040;
  localparam int AddrLearnPeriod = 'h1044;
  localparam int AddrLearnShift = 'h1048;
  localparam int AddrEstStatus = 'h104C;
  localparam int AddrSnapshot = 'h1100;
  localparam int BaseAcqEst = 'h1200;
  localparam int BaseWeightSingle = 'h1300;
  localparam int BaseWeightDual = 'h1320;
  localparam int BaseFilterSingle = 'h1340;
  localparam int BaseFilterDual = 'h1350;
  localparam int BaseSnap = 'h2000;
  localparam int BaseCapture = 'h4000;
  localparam int CaptureFrames = 256;

  localparam int IrqQualLoss0 = 0;
  localparam int IrqQualLoss1 = 1;
  localparam int IrqEstRange = 2;
  localparam int IrqTrimRail = 3;
  localparam int IrqPattern = 4;
  localparam int IrqCaptureDone = 5;
  localparam int IrqSwitchDone = 6;
  localparam int IrqAcqDone = 7;
  localparam int ErrCaptureRefused = 4;
  localparam int ErrAutoDropped = 5;

  localparam real Ts = 1048576.0;  // 2^-20 Ts units per Ts
  localparam real SpurLimit = -70.0;
  localparam real RmseTarget = 0.002;
  localparam real ToneAmplitude = 1800.0;
  localparam real GaussRms = 360.0;
  localparam int Frames = 1 << 17;
  localparam int TrimThresholdReset = 3146;

  // Calibration settings, reset values unless a test or a plusarg changes them
  int est_window;
  int beta_k;
  int block_log2;
  bit recursive;
  int est_ref;
  longint sigma2;
  int acq_passes;
  int acq_settled;
  int track_init;
  int track_floor;
  int offset_shift;
  int gain_shift;
  int og_ramp;
  int trim_threshold;
  int weights[6];
  int filter[3];
  int dual_weights[6];  // dual-input registers, the same as the single-input ones unless given
  int dual_filter[3];
  bit dual_weights_given;
  bit dual_filter_given;
  int frames;

  // Error budget printout and substitution of one family from the front end's truth
  bit budget;
  bit budget_from_model;  // budget lines take no simulated time
  bit truth_og;
  bit truth_skew;
  bit truth_skew_loaded;

  bit dual;
  int channels;
  int groups;
  lane_map_t map;
  tic_capture capture;

  function new(string test_name, virtual tic_tb_if vif, longint unsigned seed);
    super.new(test_name, vif, seed);
    est_window = 8;
    beta_k = 12;
    block_log2 = 13;
    recursive = 0;
    est_ref = 0;
    sigma2 = 0;
    acq_passes = 3;
    acq_settled = 16;
    track_init = 1;
    track_floor = 12;
    offset_shift = 1;
    gain_shift = 1;
    og_ramp = 9;
    trim_threshold = TrimThresholdReset;
    weights = '{4096, 0, 0, 0, 0, 0};
    filter = '{4096, 0, 0};
    frames = Frames;
    budget = 0;
    truth_og = 0;
    truth_skew = 0;
    truth_skew_loaded = 0;
    dual_weights_given = 0;
    dual_filter_given = 0;
    dual = 0;
    channels = LANES;
    groups = 1;
    for (int l = 0; l < LANES; l++) map[l] = lane_idx_t'(l);
  endfunction

  // SETTINGS

  function void parse_list(string text, ref int values[$]);
    int start = 0;
    values.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        values.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
    end
  endfunction

  // Plusargs override the settings: +EST_W, +BETA_K, +BLOCK_LOG2, +RECURSIVE, +SIGMA2,
  // +ACQ_PASSES, +ACQ_SETTLED, +TRACK_INIT, +TRACK_FLOOR, +OFFSET_SHIFT, +GAIN_SHIFT, +OG_RAMP,
  // +TRIM_THRESHOLD, +FRAMES, and +WEIGHTS=w0,...,w5 and +FILTER=f0,f1,f2 with 12 fraction bits.
  // +DUAL_WEIGHTS and +DUAL_FILTER give the dual-input registers a set of their own.
  // +BUDGET prints the error budget lines every 2^14 frames from 2^15. +TRUTH_OG loads offsets and
  // gains from the front end and slows their loops to 2^-15, +TRUTH_SKEW loads codes and d once
  // every group tracks and stops the tracker and tracking events.
  function void read_overrides();
    string text;
    int values[$];
    budget = $test$plusargs("BUDGET");
    truth_og = $test$plusargs("TRUTH_OG");
    truth_skew = $test$plusargs("TRUTH_SKEW");
    void'($value$plusargs("EST_W=%d", est_window));
    void'($value$plusargs("BETA_K=%d", beta_k));
    void'($value$plusargs("BLOCK_LOG2=%d", block_log2));
    void'($value$plusargs("RECURSIVE=%d", recursive));
    void'($value$plusargs("SIGMA2=%d", sigma2));
    void'($value$plusargs("ACQ_PASSES=%d", acq_passes));
    void'($value$plusargs("ACQ_SETTLED=%d", acq_settled));
    void'($value$plusargs("TRACK_INIT=%d", track_init));
    void'($value$plusargs("TRACK_FLOOR=%d", track_floor));
    void'($value$plusargs("OFFSET_SHIFT=%d", offset_shift));
    void'($value$plusargs("GAIN_SHIFT=%d", gain_shift));
    void'($value$plusargs("OG_RAMP=%d", og_ramp));
    void'($value$plusargs("TRIM_THRESHOLD=%d", trim_threshold));
    void'($value$plusargs("FRAMES=%d", frames));
    if ($value$plusargs("WEIGHTS=%s", text)) begin
      parse_list(text, values);
      check(values.size() == 6, {"six weights in +WEIGHTS=", text});
      foreach (values[i]) if (i < 6) weights[i] = values[i];
    end
    if ($value$plusargs("FILTER=%s", text)) begin
      parse_list(text, values);
      check(values.size() == 3, {"three taps in +FILTER=", text});
      foreach (values[i]) if (i < 3) filter[i] = values[i];
    end
    dual_weights_given = $value$plusargs("DUAL_WEIGHTS=%s", text);
    if (dual_weights_given) begin
      parse_list(text, values);
      check(values.size() == 6, {"six weights in +DUAL_WEIGHTS=", text});
      foreach (values[i]) if (i < 6) dual_weights[i] = values[i];
    end
    dual_filter_given = $value$plusargs("DUAL_FILTER=%s", text);
    if (dual_filter_given) begin
      parse_list(text, values);
      check(values.size() == 3, {"three taps in +DUAL_FILTER=", text});
      foreach (values[i]) if (i < 3) dual_filter[i] = values[i];
    end

    // The smallest loop gain the registers allow, 2^-15 per window. No setting stops these
    // loops alone, because FREEZE stops every loop.
    if (truth_og) begin
      offset_shift = 15;
      gain_shift = 15;
      og_ramp = 0;
    end

    // Tracker gain 2^-31 and no tracking event, since abs(d) never exceeds 31457
    if (truth_skew) begin
      track_init = 31;
      track_floor = 31;
      trim_threshold = SKEW_LIMIT;
    end
  endfunction

  function string mode_name();
    if (dual) return "dual";
    return "single";
  endfunction

  function string settings_text();
    return $sformatf(
        "w %0d, BETA_K %0d, BLOCK_LOG2 %0d, RECURSIVE %0d, ACQ_PASSES %0d, ACQ_SETTLED %0d, TRACK_GAIN %0d/%0d, OG_GAIN %0d/%0d/%0d, TRIM_THRESHOLD %0d, weights %0d %0d %0d %0d %0d %0d, filter %0d %0d %0d",
        est_window,
        beta_k,
        block_log2,
        recursive,
        acq_passes,
        acq_settled,
        track_init,
        track_floor,
        offset_shift,
        gain_shift,
        og_ramp,
        trim_threshold,
        weights[0],
        weights[1],
        weights[2],
        weights[3],
        weights[4],
        weights[5],
        filter[0],
        filter[1],
        filter[2]
    );
  endfunction

  function bit [31:0] est_ctrl_value(bit enable);
    return {7'b0, enable, 3'b0, 5'(est_ref), 3'b0, 5'(block_log2), 2'b0, 5'(beta_k), recursive};
  endfunction

  // Write every calibration setting, EST_CTRL last
  task configure_cal(bit enable);
    void'($value$plusargs("SB_PRINT=%d", sb.print_limit));
    wr(AddrEstWindow, 32'(est_window));
    wr(AddrEstSigma2, 32'(sigma2));
    wr(AddrAcqPasses, 32'(acq_passes));
    wr(AddrAcqSettled, 32'(acq_settled));
    wr(AddrTrackGain, {19'b0, 5'(track_floor), 3'b0, 5'(track_init)});
    wr(AddrOgGain, {12'b0, 4'(og_ramp), 4'b0, 4'(gain_shift), 4'b0, 4'(offset_shift)});
    // Written only when overridden, so that the other writes keep their slots
    if (trim_threshold != TrimThresholdReset) wr(AddrTrimThreshold, 32'(trim_threshold));
    for (int i = 0; i < 6; i++) begin
      wr(BaseWeightSingle + 4 * i, 32'(weights[i]));
      wr(BaseWeightDual + 4 * i, 32'(dual_weights_given ? dual_weights[i] : weights[i]));
    end
    for (int i = 0; i < 3; i++) begin
      wr(BaseFilterSingle + 4 * i, 32'(filter[i]));
      wr(BaseFilterDual + 4 * i, 32'(dual_filter_given ? dual_filter[i] : filter[i]));
    end
    wr(AddrEstCtrl, est_ctrl_value(enable));
    note({"calibration settings: ", settings_text()});
    if (dual_weights_given || dual_filter_given)
      note($sformatf(
           "dual-input weights %0d %0d %0d %0d %0d %0d, filter %0d %0d %0d",
           dual_weights_given ? dual_weights[0] : weights[0],
           dual_weights_given ? dual_weights[1] : weights[1],
           dual_weights_given ? dual_weights[2] : weights[2],
           dual_weights_given ? dual_weights[3] : weights[3],
           dual_weights_given ? dual_weights[4] : weights[4],
           dual_weights_given ? dual_weights[5] : weights[5],
           dual_filter_given ? dual_filter[0] : filter[0],
           dual_filter_given ? dual_filter[1] : filter[1],
           dual_filter_given ? dual_filter[2] : filter[2]
           ));
  endtask

  // FRONT END

  // Mismatch and noise of the targets: skews within 0.06 Ts, gains within 2%, offsets within
  // 16 LSB, trim steps off by up to 20%, white noise for 60 dB SNR on a tone of rms_or_amp
  task impairments(real noise_rms);
    env.fe.randomize_mismatch(0.06, 0.02, 16.0, 0.2);
    env.fe.noise_rms = noise_rms;
  endtask

  // Tone on an odd bin of the 8192-point FFT, stepping from 0.02 to 0.24 fs with the index
  function real tone_for(int index);
    real freq = 0.02 + 0.22 * real'(index % 20) / 19.0;
    int  bin = int'($floor(freq * 8192.0 + 0.5)) | 1;
    if (bin < 165) bin = 165;
    if (bin > 1965) bin = 1965;
    return real'(bin) / 8192.0;
  endfunction

  function real odd_bin(real freq);
    return real'(int'($floor(freq * 8192.0 + 0.5)) | 1) / 8192.0;
  endfunction

  // The trim step assumption of the specification against the front end: the nominal step is
  // the reset step, no step error exceeds 20%, and every channel's offset from the reference
  // lies within 63 true steps and the digital range.
  task check_step_assumption();
    real worst_margin = 1.0;
    bit [31:0] data;
    check(env.fe.step_nominal == real'(STEP_RESET) / Ts, $sformatf(
          "front end nominal step %0.6f Ts is the reset step", env.fe.step_nominal));
    check(env.fe.step_nominal >= 0.0018, "nominal step at least 0.0018 Ts");
    for (int g = 0; g < groups; g++) begin
      int ref_channel = int'(map[g*channels+est_ref]);
      for (int c = 0; c < channels; c++) begin
        int  p = int'(map[g*channels+c]);
        real need = env.fe.skew[p] - env.fe.skew[ref_channel];
        real margin;
        if (need < 0.0) need = -need;
        margin = 63.0 * env.fe.step_true(p) + 0.03 - need;
        check(env.fe.step_error[p] <= 0.2 && env.fe.step_error[p] >= -0.2, $sformatf(
              "lane %0d step error %0.3f within 20%%", p, env.fe.step_error[p]));
        if (margin < worst_margin) worst_margin = margin;
      end
    end
    check(worst_margin >= 0.0, $sformatf(
          "every channel within reach of the trims, smallest margin %0.4f Ts", worst_margin));
    note($sformatf(
         "trim reach: smallest margin %0.4f Ts with nominal step %0.6f Ts",
         worst_margin,
         env.fe.step_nominal
         ));
    rd(BASE_TRIM_STEP + 4 * (LANES - 1), data);
    check(data == 32'(STEP_RESET), $sformatf("TRIM_STEP reset value %0d", data));
  endtask

  function void print_mismatch();
    for (int p = 0; p < LANES; p++) begin
      note($sformatf(
           "lane %0d: skew %0.5f Ts, gain %0.5f, offset %0.2f LSB, step error %0.3f",
           p,
           env.fe.skew[p],
           env.fe.gain[p],
           env.fe.offset[p],
           env.fe.step_error[p]
           ));
    end
  endfunction

  // MODES

  // Enter a mode from reset: dual-input mode through a switch at sync with a random map
  task enter_mode(bit dual_mode, bit random_lanes = 1);
    longint switch_slot;
    dual = dual_mode;
    groups = dual ? 2 : 1;
    channels = dual ? LANES / 2 : LANES;
    if (!dual) return;
    map = random_lanes ? random_map() : identity_map();
    write_map(1, map);
    switch_at_sync(1'b1, map, switch_slot);
  endtask

  task switch_mode(bit dual_mode, lane_map_t new_map, output longint switch_slot);
    dual = dual_mode;
    groups = dual ? 2 : 1;
    channels = dual ? LANES / 2 : LANES;
    map = new_map;
    switch_at_sync(dual_mode, new_map, switch_slot);
  endtask

  task freeze_wait(bit on);
    bit [31:0] data;
    freeze(on);
    if (!on) return;
    for (int i = 0; i < 200; i++) begin
      rd(ADDR_STATUS, data);
      if (data[3]) break;
    end
    check(data[3], "FREEZE_ACK after freeze");
  endtask

  // ESTIMATES

  // Total correction of each channel of a group, (code - 64) x step + d, in Ts
  task read_totals(int g, output real total[$], output int code[$], output int skew[$]);
    bit [31:0] data;
    total.delete();
    code.delete();
    skew.delete();
    for (int c = 0; c < channels; c++) begin
      int l = g * channels + c;
      int step;
      rd(BASE_TRIM_CODE + 4 * l, data);
      code.push_back(int'(data));
      rd(BASE_TRIM_STEP + 4 * l, data);
      step = int'(data);
      rd(BASE_SKEW + 4 * l, data);
      skew.push_back(int'($signed(data)));
      total.push_back((real'(code[c] - 64) * real'(step) + real'(skew[c])) / Ts);
    end
  endtask

  // Eq. (15) of a group: RMS over the channels other than the reference of the error of the
  // estimate relative to the reference against the true skew relative to the reference.
  // residual is the same figure for the sampling error that the front end actually leaves.
  task skew_rmse(int g, output real rmse, output real residual, output int rail);
    real total[$];
    int code[$];
    int skew[$];
    real sum = 0.0;
    real sum_residual = 0.0;
    int ref_channel = est_ref % channels;
    int p_ref = int'(map[g*channels+ref_channel]);
    read_totals(g, total, code, skew);
    rail = 0;
    for (int c = 0; c < channels; c++) begin
      int p = int'(map[g*channels+c]);
      real error = (total[c] - total[ref_channel]) - (env.fe.skew[p] - env.fe.skew[p_ref]);
      real left = (env.fe.effective_skew(
          p
      ) - real'(skew[c]) / Ts) - (env.fe.effective_skew(
          p_ref
      ) - real'(skew[ref_channel]) / Ts);
      if (code[c] == 0 || code[c] == 127) rail++;
      if (c == ref_channel) continue;
      sum += error * error;
      sum_residual += left * left;
    end
    rmse = $sqrt(sum / real'(channels - 1));
    residual = $sqrt(sum_residual / real'(channels - 1));
  endtask

  // Per channel: code, learned step, d, the true skew and the sampling error left, in Ts
  task print_channels(int g);
    real total[$];
    int code[$];
    int skew[$];
    bit [31:0] data;
    read_totals(g, total, code, skew);
    for (int c = 0; c < channels; c++) begin
      int p = int'(map[g*channels+c]);
      int offset;
      int gain;
      rd(BASE_OFFSET + 4 * (g * channels + c), data);
      offset = int'($signed(data));
      rd(BASE_GAIN + 4 * (g * channels + c), data);
      gain = int'($signed(data));
      note($sformatf(
           "group %0d channel %0d (lane %0d): code %0d, d %0.5f, total %0.5f, true skew %0.5f, true step %0.6f, left %0.5f Ts; offset %0.2f LSB (true %0.2f), gain %0.5f (1 / true %0.5f)",
           g,
           c,
           p,
           code[c],
           real'(skew[c]) / Ts,
           total[c],
           env.fe.skew[p],
           env.fe.step_true(
               p
           ),
           env.fe.effective_skew(
               p
           ) - real'(skew[c]) / Ts,
           real'(offset) / 16.0,
           env.fe.offset[p],
           1.0 + real'(gain) / 262144.0,
           1.0 / env.fe.gain[p]
           ));
    end
  endtask

  // TRUTH AND BUDGET

  // Offsets and gains of the front end, relative to each group's mean, loaded through the
  // staging set. The offset leaves every channel with the same output offset after its gain.
  task load_truth_og();
    int offset[LANES];
    int gain[LANES];
    bit [31:0] data;
    wr(ADDR_ERR, 32'h3F);
    for (int g = 0; g < groups; g++) begin
      real mean_offset = 0.0;
      real mean_inverse = 0.0;
      for (int c = 0; c < channels; c++) begin
        int p = int'(map[g*channels+c]);
        mean_offset += env.fe.offset[p] / real'(channels);
        mean_inverse += 1.0 / env.fe.gain[p] / real'(channels);
      end
      for (int c = 0; c < channels; c++) begin
        int  l = g * channels + c;
        int  p = int'(map[l]);
        real scale = 1.0 / (env.fe.gain[p] * mean_inverse);
        gain[l] = int'($floor((scale - 1.0) * 262144.0 + 0.5));
        scale = 1.0 + real'(gain[l]) / 262144.0;
        offset[l] = int'($floor(16.0 * (env.fe.offset[p] - mean_offset / scale) + 0.5));
        wr(BASE_OFFSET_STAGE + 4 * l, 32'(offset[l]));
        wr(BASE_GAIN_STAGE + 4 * l, 32'(gain[l]));
      end
    end
    apply_now(3'b011);
    rd(ADDR_ERR, data);
    check(!data[ERR_APPLY_REFUSED], "offset and gain load from the truth accepted");
    for (int l = 0; l < groups * channels; l++) begin
      rd_expect(BASE_OFFSET + 4 * l, 32'(offset[l]));
      rd_expect(BASE_GAIN + 4 * l, 32'(gain[l]));
    end
    note("offsets and gains loaded from the front end, loop gain 2^-15");
  endtask

  // Codes to the nearest true step from the reference channel, then d to the sampling error
  // left, less its group mean. Both are refused unless frozen with no event busy.
  task load_truth_skew();
    int code[LANES];
    int skew[LANES];
    int moved = 0;
    int clamped = 0;
    bit [31:0] data;
    freeze_wait(1);
    wr(ADDR_ERR, 32'h3F);
    for (int g = 0; g < groups; g++) begin
      int p_ref = int'(map[g*channels+est_ref%channels]);
      for (int c = 0; c < channels; c++) begin
        int l = g * channels + c;
        int p = int'(map[l]);
        rd(BASE_TRIM_CODE + 4 * l, data);
        code[l] = int'(data);
        check(code[l] == env.fe.code[p], $sformatf("lane %0d: landed code is the running code", p));
        if (c != est_ref % channels) begin
          real need = env.fe.effective_skew(p) - env.fe.effective_skew(p_ref);
          int  target = code[l] + int'($floor(need / env.fe.step_true(p) + 0.5));
          if (target < 0) target = 0;
          if (target > 127) target = 127;
          if (target != code[l]) moved++;
          code[l] = target;
        end
        wr(BASE_TRIM_STAGE + 4 * l, 32'(code[l]));
      end
    end
    if (moved > 0) begin
      wr(ADDR_TRIM_MOVE, 1);
      rd(ADDR_ERR, data);
      check(!data[ERR_MOVE_REFUSED], "trim move to the true codes accepted");
      wait_event_done(200);
      wait_slots(10);
    end

    for (int g = 0; g < groups; g++) begin
      real mean_left = 0.0;
      for (int c = 0; c < channels; c++) begin
        mean_left += env.fe.channel_skew(g * channels + c) / real'(channels);
      end
      for (int c = 0; c < channels; c++) begin
        int l = g * channels + c;
        check(env.fe.code[int'(map[l])] == code[l], $sformatf(
              "lane %0d runs code %0d", map[l], code[l]));
        skew[l] = int'($floor((env.fe.channel_skew(l) - mean_left) * Ts + 0.5));
        if (skew[l] > SKEW_LIMIT || skew[l] < -SKEW_LIMIT) clamped++;
        if (skew[l] > SKEW_LIMIT) skew[l] = SKEW_LIMIT;
        if (skew[l] < -SKEW_LIMIT) skew[l] = -SKEW_LIMIT;
        wr(BASE_SKEW_STAGE + 4 * l, 32'(skew[l]));
      end
    end
    apply_now(3'b100);
    rd(ADDR_ERR, data);
    check(!data[ERR_APPLY_REFUSED], "skew load from the truth accepted");
    for (int l = 0; l < groups * channels; l++) rd_expect(BASE_SKEW + 4 * l, 32'(skew[l]));
    freeze(0);
    note($sformatf(
         "codes and d loaded from the front end at slot %0d: %0d codes moved, %0d d clamped",
         slot_now(),
         moved,
         clamped
         ));
  endtask

  // One line per channel with the front end's truth beside what the block applies: offset
  // (output LSB), gain (2^-18), d (2^-20 Ts) and code from the registers, and the true offset
  // (LSB), gain, skew and step (Ts). tic_budget.py turns them into the error budget.
  // With budget_from_model the values are taken from the model, which the scoreboard holds to
  // every register read, so that the lines leave the timing of the run as it is without them. The
  // model is not synchronized first, because that can wait for a clock edge, so it may be up to an
  // edge behind.
  task budget_lines(longint mark);
    bit [31:0] data;
    for (int g = 0; g < groups; g++) begin
      real freq = 0.0;
      real amplitude = env.fe.gauss_rms[g];
      if (env.fe.source[g] == SRC_TONES && env.fe.tones[g].size() > 0) begin
        freq = env.fe.tones[g][0].freq;
        amplitude = env.fe.tones[g][0].amp;
      end
      note($sformatf(
           "BUDGET_INPUT %0d g %0d K %0d freq %0.8f amp %0.3f", mark, g, channels, freq, amplitude
           ));
      for (int c = 0; c < channels; c++) begin
        int l = g * channels + c;
        int p = int'(map[l]);
        int offset;
        int gain;
        int skew;
        int code;
        if (budget_from_model) begin
          offset = sb.model.work[sb.model.mode].offset[l];
          gain = sb.model.work[sb.model.mode].gain[l];
          skew = sb.model.work[sb.model.mode].skew[l];
          code = sb.model.code[sb.model.mode][l];
        end else begin
          rd(BASE_OFFSET + 4 * l, data);
          offset = int'($signed(data));
          rd(BASE_GAIN + 4 * l, data);
          gain = int'($signed(data));
          rd(BASE_SKEW + 4 * l, data);
          skew = int'($signed(data));
          rd(BASE_TRIM_CODE + 4 * l, data);
          code = int'(data);
        end
        note($sformatf(
             "BUDGET %0d g %0d c %0d lane %0d offset %0d gain %0d d %0d code %0d landed %0d true_offset %0.6f true_gain %0.9f true_skew %0.9f true_step %0.9f",
             mark,
             g,
             c,
             p,
             offset,
             gain,
             skew,
             code,
             env.fe.code[p],
             env.fe.offset[p],
             env.fe.gain[p],
             env.fe.skew[p],
             env.fe.step_true(
                 p
             )
             ));
      end
    end
  endtask

  // Work at every 2^14-frame mark of a calibration run
  task checkpoint(longint mark);
    bit [31:0] status;
    bit tracking = 1;
    if (budget && mark >= longint'(1 << 15)) budget_lines(mark);
    if (!truth_skew || truth_skew_loaded) return;
    rd(AddrEstStatus, status);
    for (int g = 0; g < groups; g++) if (status[2*g+:2] != 2'd2) tracking = 0;
    if (!tracking) return;
    load_truth_skew();
    truth_skew_loaded = 1;
  endtask

  task check_truth_loaded();
    if (truth_skew) check(truth_skew_loaded, "codes and d loaded from the truth before the end");
  endtask

  // Status and skew figures of the running mode
  task report_progress(string tag, output real rmse[GROUPS], output real residual[GROUPS]);
    bit [31:0] status;
    bit [31:0] qual;
    bit [31:0] count;
    rd(AddrEstStatus, status);
    rd(AddrQualStatus, qual);
    rd(AddrQualCount, count);
    for (int g = 0; g < GROUPS; g++) begin
      rmse[g] = 0.0;
      residual[g] = 0.0;
    end
    for (int g = 0; g < groups; g++) begin
      int rail;
      skew_rmse(g, rmse[g], residual[g], rail);
      note($sformatf(
           "%s group %0d: state %0d, passes %0d, qualified windows %0d, last fail reasons %07b, eq. (15) RMSE %0.5f Ts, residual %0.5f Ts, %0d codes at a rail",
           tag,
           g,
           g == 0 ? status[1:0] : status[3:2],
           g == 0 ? status[7:4] : status[11:8],
           g == 0 ? count[15:0] : count[31:16],
           g == 0 ? qual[6:0] : qual[14:8],
           rmse[g],
           residual[g],
           rail
           ));
    end
  endtask

  // One line per group: state, loop count, the sampling error each channel has left relative to
  // the reference (1e-5 Ts), the codes and steps, and the offset and gain errors left (0.1 LSB and
  // 1e-4). Every read is held to the model, so a trace every window checks each write-back.
  task trace_line(longint mark);
    bit [31:0] status;
    bit [31:0] loops;
    bit [31:0] data;
    rd(AddrEstStatus, status);
    rd(ADDR_OG_COUNT, loops);
    for (int g = 0; g < groups; g++) begin
      string lefts = "";
      string codes = "";
      string steps = "";
      string offsets = "";
      string gains = "";
      int ref_lane = int'(map[g*channels+est_ref%channels]);
      real ref_left;
      rd(BASE_SKEW + 4 * (g * channels + est_ref % channels), data);
      ref_left = env.fe.effective_skew(ref_lane) - real'(int'($signed(data))) / Ts;
      for (int c = 0; c < channels; c++) begin
        int  l = g * channels + c;
        int  p = int'(map[l]);
        real left;
        real offset_error;
        real gain_error;
        rd(BASE_SKEW + 4 * l, data);
        left = env.fe.effective_skew(p) - real'(int'($signed(data))) / Ts - ref_left;
        rd(BASE_TRIM_CODE + 4 * l, data);
        codes = {codes, $sformatf(" %0d", int'(data))};
        rd(BASE_TRIM_STEP + 4 * l, data);
        steps = {steps, $sformatf(" %0d", int'(data))};
        rd(BASE_OFFSET + 4 * l, data);
        offset_error = real'(int'($signed(data))) / 16.0 - env.fe.offset[p];
        rd(BASE_GAIN + 4 * l, data);
        gain_error = (1.0 + real'(int'($signed(data))) / 262144.0) * env.fe.gain[p] - 1.0;
        lefts = {lefts, $sformatf(" %0d", int'($floor(left * 1.0e5 + 0.5)))};
        offsets = {offsets, $sformatf(" %0d", int'($floor(offset_error * 10.0 + 0.5)))};
        gains = {gains, $sformatf(" %0d", int'($floor(gain_error * 1.0e4 + 0.5)))};
      end
      note($sformatf(
           "TRACE %0d g %0d state %0d passes %0d loops %0d left%s codes%s steps%s offsets%s gains%s",
           mark,
           g,
           g == 0 ? status[1:0] : status[3:2],
           g == 0 ? status[7:4] : status[11:8],
           int'(loops[16*g+:16]),
           lefts,
           codes,
           steps,
           offsets,
           gains
           ));
    end
  endtask

  // With +CAL_TRACE=n, a trace line every n windows after start + first and before start + last
  task trace_span(longint start, longint first, longint last);
    int trace = 0;
    longint step;
    void'($value$plusargs("CAL_TRACE=%d", trace));
    if (trace <= 0) return;
    step = longint'(trace) << est_window;
    for (longint mark = first + step; mark < last; mark += step) begin
      wait_slot(start + mark);
      trace_line(mark);
    end
  endtask

  // Run for a number of frames from a start slot, with a report every 2^14 frames
  task run_frames(longint start, int count, string tag);
    real rmse[GROUPS];
    real residual[GROUPS];
    for (longint mark = 1 << 14; mark <= longint'(count); mark += 1 << 14) begin
      trace_span(start, mark - (1 << 14), mark);
      wait_slot(start + mark);
      report_progress($sformatf("%s, %0d frames", tag, mark), rmse, residual);
      checkpoint(mark);
    end
    wait_slot(start + longint'(count));
  endtask

  // SPURS

  // Capture points samples of every group from the stream, run the spectrum script on each and
  // return the worst spur. Every line of the script's report is printed.
  task measure_spurs(string tag, int points, output real worst, output bit ok, input int lead = 40);
    string path;
    wait_slots(lead);
    if (capture == null) begin
      capture = new();
      env.mon.add_listener(capture);
    end
    void'($system({"mkdir -p ", run_dir()}));
    path = $sformatf("%s/%s_%0d_%0d_%s.txt", run_dir(), name, LANES, seed, tag);
    capture.arm(points / channels, dual);
    capture.wait_done();
    ok = capture.write_file(path);
    check(ok, {"capture written to ", path});
    worst = -400.0;
    for (int g = 0; g < groups; g++) begin
      real group_worst;
      int  status = spectrum(path, g, points, group_worst);
      if (status != 0) ok = 0;
      if (group_worst > worst) worst = group_worst;
    end
    if (worst <= -400.0) ok = 0;
    note($sformatf(
         "%s: worst spur %0.2f dBc over %0d points from edge %0d",
         tag,
         worst,
         points,
         capture.first_edge
         ));
    if (!ok) note($sformatf("%s: MISS or script error", tag));
  endtask

  function bit contains(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  function int spectrum(string path, int g, int points, output real worst);
    string out_path = $sformatf("%s.g%0d.out", path, g);
    string line;
    int status;
    int file;
    status = $system(
        $sformatf(
            "OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 python3 dv/python/tic_spectrum.py %s --group %0d --limit %0.1f --points %0d > %s 2>&1",
            path,
            g,
            SpurLimit,
            points,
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
      if (!contains(
              line, "unresolved"
          ) && $sscanf(
              line, "%f fs %f dBc", freq, level
          ) == 2 && level > worst)
        worst = level;
      $write("  %s", line);
    end
    $fclose(file);
    return status;
  endfunction

  // Freeze, keep the given input and measure, then release
  task frozen_spurs(string tag, int points, output real worst, output bit ok);
    freeze_wait(1);
    measure_spurs(tag, points, worst, ok);
    freeze(0);
  endtask

  // Frames flagged between two slots
  function int flagged_frames(longint first, longint last);
    return flags.flagged_between(slot_edge(first + longint'(LATENCY)),
                                 slot_edge(last + longint'(LATENCY)));
  endfunction

  // Tones of the spur runs: group 0 at tone_for(seed - 1), group 1 ten steps on
  task spur_tones(output real freq[GROUPS]);
    freq[0] = tone_for(int'(seed) - 1);
    freq[1] = tone_for(int'(seed) + 9);
    for (int g = 0; g < GROUPS; g++) begin
      env.fe.set_silence(g);
      env.fe.add_tone(g, ToneAmplitude, freq[g], rng.uniform_range(0.0, 6.28));
    end
  endtask
endclass

// 1. EXPERIMENT 1 OF THE REFERENCE PAPER
// Small build, dual-input mode, group 0 carries the 4-way case of Table I.
class tic_test_cal_experiment1 extends tic_target_test;
  localparam real Tolerance = 0.003;
  localparam int WindowLog2 = 9;

  tic_tap_model tap;
  int read_offset[$][$];
  int read_gain[$][$];
  int read_code[$][$];
  int read_skew[$][$];
  int read_step[$][$];
  int pin_code[$][$];
  int offset_fraction[4];
  int gain_fraction[4];

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("cal_experiment1", vif, seed);
    watchdog_cycles = 100000;
  endfunction

  function int snap_address(int quantity, int l, int word);
    return BaseSnap + 'h200 * quantity + 16 * l + 4 * word;
  endfunction

  task read_snap(int quantity, int l, output longint value);
    bit [31:0] word[3];
    for (int w = 0; w < 3; w++) rd(snap_address(quantity, l, w), word[w]);
    check(word[0][31:16] == 0 && word[1][31:16] == 0, $sformatf(
          "SNAP %0d lane %0d: upper halves of words 0 and 1 are zero", quantity, l));
    value = longint'({word[2][15:0], word[1][15:0], word[0][15:0]});
    if (quantity == 4) begin
      value = longint'($signed({word[2][15:0], word[1][15:0], word[0][15:0]}));
      check(word[2][31:16] == {16{word[2][15]}}, $sformatf(
            "SNAP A lane %0d: word 2 sign extended (%08h)", l, word[2]));
    end else begin
      check(word[2][31:16] == 0, $sformatf("SNAP %0d lane %0d: word 2 zero extended", quantity, l));
    end
  endtask

  function int bit_length(longint value);
    return cal_leading_one(value) + 1;
  endfunction

  // Offset and gain loops of the specification on the window sums of a window. The fractions of
  // the channels carry over from one window's update to the next.
  // Loop gain r 2^-(s + 9) of a loop with shift S at loop count n, as the specification writes it
  function void loop_gain(int count, int loop_shift, output int gain_shift_out, output int scale);
    int l = bit_length(longint'(count) + 1) - 1;
    int below = int'(((longint'(count) + 1) - (longint'(1) << l)) * 256 >>> l);
    int ramp = (l < og_ramp) ? l : og_ramp;
    gain_shift_out = (loop_shift > ramp) ? loop_shift : ramp;
    scale = (loop_shift <= l && l < og_ramp) ? 512 - below : 512;
  endfunction

  // Offset and gain loops of the specification on the window sums of a window. The fractions of
  // the channels carry over from one window's update to the next.
  function void loop_update(tic_window_record record, tic_window_record taken, int g,
                            int offset[$], int gain[$], output int offset_next[$],
                            output int gain_next[$]);
    int scale = 16 - bit_length(taken.eligible[g] - 1);
    int so, ro, gs, rg;
    longint mean[$];
    longint power[$];
    longint mean_sum = 0;
    longint offset_sum = 0;
    longint power_sum = 0;
    longint gain_sum = 0;
    longint power_mean;
    longint largest = 0;
    int norm;
    int shift;
    offset_next.delete();
    gain_next.delete();
    loop_gain(record.loop_count[g], offset_shift, so, ro);
    loop_gain(record.loop_count[g], gain_shift, gs, rg);
    for (int c = 0; c < channels; c++) begin
      mean.push_back(taken.gated_z[g*channels+c] <<< scale);
      power.push_back(taken.gated_zz[g*channels+c] <<< scale);
      mean_sum += mean[c];
      power_sum += power[c];
      offset_sum += longint'(offset[c]);
      gain_sum += longint'(gain[c]);
    end
    power_mean = power_sum >> $clog2(channels);
    for (int c = 0; c < channels; c++) begin
      longint deviation = power[c] - power_mean;
      if (deviation < 0) deviation = -deviation;
      if (deviation > largest) largest = deviation;
    end
    norm = cal_leading_one(power_mean) + gs;
    if (bit_length(largest) + 6 > norm) norm = bit_length(largest) + 6;
    shift = norm - 33 + 9;
    for (int c = 0; c < channels; c++) begin
      longint error = mean[c] - (mean_sum >>> $clog2(channels));
      longint delta = ((error * ro) >>> (so + 9)) - (offset_sum <<< (12 - $clog2(channels)));
      longint total = cal_clamp(
          (longint'(offset[c]) <<< 16) + longint'(offset_fraction[c]) + delta,
          -(longint'(2048) <<< 16),
          longint'(2047) <<< 16
      );
      longint rounded = (total + 32768) >>> 16;
      longint deviation;
      longint scaled;
      longint gain_delta;
      offset_next.push_back(int'(rounded));
      offset_fraction[c] = int'(total - (rounded <<< 16));
      if (power_mean == 0) begin
        gain_next.push_back(gain[c]);
        continue;
      end
      deviation = (power[c] - power_mean) * rg;
      scaled = (shift >= 0) ? (deviation >>> shift) : (deviation <<< -shift);
      gain_delta = cal_clamp(-scaled - (gain_sum <<< (12 - $clog2(channels))), -(longint'(1) << 33),
                             longint'(1) << 33);
      total = cal_clamp(
          (longint'(gain[c]) <<< 16) + longint'(gain_fraction[c]) + gain_delta,
          -(longint'(32768) <<< 16),
          longint'(32767) <<< 16
      );
      rounded = (total + 32768) >>> 16;
      gain_next.push_back(int'(rounded));
      gain_fraction[c] = int'(total - (rounded <<< 16));
    end
  endfunction

  // Read the group's coefficients; offsets and gains first, because the write-backs of the
  // window start at edge E + 160
  task read_coefficients();
    int offset[$];
    int gain[$];
    int code[$];
    int skew[$];
    int step[$];
    int pins[$];
    bit [31:0] data;
    for (int c = 0; c < channels; c++) begin
      rd(BASE_OFFSET + 4 * c, data);
      offset.push_back(int'($signed(data)));
      rd(BASE_GAIN + 4 * c, data);
      gain.push_back(int'($signed(data)));
    end
    for (int c = 0; c < channels; c++) begin
      rd(BASE_TRIM_CODE + 4 * c, data);
      code.push_back(int'(data));
      rd(BASE_SKEW + 4 * c, data);
      skew.push_back(int'($signed(data)));
      rd(BASE_TRIM_STEP + 4 * c, data);
      step.push_back(int'(data));
      pins.push_back(int'(vif.trim_code[c]));
    end
    read_offset.push_back(offset);
    pin_code.push_back(pins);
    read_gain.push_back(gain);
    read_code.push_back(code);
    read_skew.push_back(skew);
    read_step.push_back(step);
  endtask

  // From loop gains of 2^-4 on, the loops take the window before the decided one, and only when
  // that window ran too
  function bit loop_late(int count);
    int so, ro, gs, rg;
    loop_gain(count, offset_shift, so, ro);
    loop_gain(count, gain_shift, gs, rg);
    return so >= 4 && gs >= 4;
  endfunction

  // Compare the plane with the tap model after the decision of window j
  task poll_window(int j, tic_window_record record, tic_window_record previous,
                   tic_window_record earlier);
    bit [31:0] data;
    int mismatches = 0;
    bit late = previous != null && loop_late(previous.loop_count[0]);
    bit waiting = earlier != null && earlier.loops_ran[0] && loop_late(earlier.loop_count[0]);
    read_coefficients();
    if (previous != null && previous.loops_ran[0] && (!late || waiting)) begin
      int offset_next[$];
      int gain_next  [$];
      loop_update(previous, late ? earlier : previous, 0, read_offset[j-1], read_gain[j-1],
                  offset_next, gain_next);
      for (int c = 0; c < channels; c++) begin
        check(read_offset[j][c] == offset_next[c] && read_gain[j][c] == gain_next[c], $sformatf(
              "window %0d channel %0d: offset %0d gain %0d, loops give %0d and %0d",
              j - 1,
              c,
              read_offset[j][c],
              read_gain[j][c],
              offset_next[c],
              gain_next[c]
              ));
      end
    end else if (previous != null) begin
      for (int c = 0; c < channels; c++) begin
        check(read_offset[j][c] == read_offset[j-1][c] && read_gain[j][c] == read_gain[j-1][c],
              $sformatf("window %0d channel %0d: offset and gain unchanged without loops", j - 1, c
              ));
      end
    end

    read_status(j, record);
    wr(AddrSnapshot, 1);
    rd(AddrSnapshot, data);
    check(data[2:1] == {record.valid[1], record.valid[0]}, $sformatf(
          "window %0d: SNAPSHOT committed-valid %02b, expected %0b%0b",
          j,
          data[2:1],
          record.valid[1],
          record.valid[0]
          ));
    for (int c = 0; c < channels; c++) begin
      longint value;
      for (int quantity = 0; quantity < 6; quantity++) begin
        longint want;
        read_snap(quantity, c, value);
        case (quantity)
          0, 1, 2: want = record.msd[c][quantity];
          3: want = record.power[c];
          4: want = record.mean[c];
          default: want = record.variance[c];
        endcase
        if (value != want) begin
          mismatches++;
          $display("[CHECK] window %0d channel %0d: SNAP %0d reads %0d, stream gives %0d", j, c,
                   quantity, value, want);
        end
      end
    end
    check(mismatches == 0, $sformatf("window %0d: every SNAP word matches the stream", j));
    note($sformatf(
         "window %0d (slots %0d to %0d): qualified %0d/%0d, reasons %07b/%07b, count %0d, state %0d, passes %0d, loops %0d, C1 %0d %0d %0d %0d, %0d SNAP mismatches",
         j,
         record.first_slot,
         record.last_slot,
         record.pass[0],
         record.pass[1],
         record.reasons[0],
         record.reasons[1],
         record.count[0],
         record.state[0],
         record.passes[0],
         record.loops_ran[0],
         record.msd[0][0],
         record.msd[1][0],
         record.msd[2][0],
         record.msd[3][0],
         mismatches
         ));
  endtask

  // Decision, counts and sequence state of window j, read before the window's events at
  // edge E + 160
  task read_status(int j, tic_window_record record);
    bit [31:0] data;
    rd(AddrQualStatus, data);
    check(data[6:0] == record.reasons[0] && data[7] == record.pass[0], $sformatf(
          "window %0d group 0: QUAL_STATUS reasons %07b qualified %0d, stream gives %07b %0d",
          j,
          data[6:0],
          data[7],
          record.reasons[0],
          record.pass[0]
          ));
    check(data[14:8] == record.reasons[1] && data[15] == record.pass[1], $sformatf(
          "window %0d group 1: QUAL_STATUS reasons %07b qualified %0d, stream gives %07b %0d",
          j,
          data[14:8],
          data[15],
          record.reasons[1],
          record.pass[1]
          ));
    rd(AddrQualCount, data);
    check(data[15:0] == 16'(record.qual_count[0]) && data[31:16] == 16'(record.qual_count[1]),
          $sformatf(
          "window %0d: QUAL_COUNT %08h, stream gives %0d and %0d",
          j,
          data,
          record.qual_count[0],
          record.qual_count[1]
          ));
    rd(AddrEstStatus, data);
    check(
        data[1:0] == 2'(record.state[0]) && data[7:4] == 4'(record.passes[0]) &&
            data[13:12] == {record.valid[1], record.valid[0]},
        $sformatf(
        "window %0d: EST_STATUS %08h, expected state %0d, passes %0d, valid %0b%0b",
        j,
        data,
        record.state[0],
        record.passes[0],
        record.valid[1],
        record.valid[0]
        ));
  endtask

  virtual task body();
    real table_one[4] = '{0.0, -0.0577, 0.0595, 0.0307};
    real skews[4] = '{0.0, -0.06, 0.06, 0.03};
    real phase = 6.283185307179586 * real'((int'(seed) - 1) % 16) / 16.0;
    longint switch_slot;
    longint window = longint'(1) << WindowLog2;
    int complete = -1;
    int after = 0;
    bit [31:0] data;

    if (LANES != 8) begin
      check(0, "Experiment 1 runs in the small build (4-way groups)");
      return;
    end
    for (int p = 0; p < 4; p++) env.fe.skew[p] = skews[p];
    for (int c = 0; c < 4; c++) begin
      offset_fraction[c] = 0;
      gain_fraction[c]   = 0;
    end
    env.fe.add_tone(0, ToneAmplitude, 0.1, phase);
    env.fe.noise_rms = 0.0;
    hw_reset();

    est_window  = WindowLog2;
    block_log2  = 11;
    acq_passes  = 1;
    acq_settled = 4;
    read_overrides();
    configure_cal(1);

    tap = new();
    tap.slot0_edge = sb.model.slot0_edge;
    tap.window_log2 = est_window;
    tap.beta_k = beta_k;
    tap.block_log2 = block_log2;
    tap.recursive = recursive;
    tap.acq_settled = acq_settled;
    tap.acq_passes = acq_passes;
    tap.settle = 4;
    env.mon.add_listener(tap);

    enter_mode(1'b1, 1'b0);
    switch_slot = sb.model.commits[$].slot;
    check(edge_now() < slot_edge(switch_slot) + longint'(LATENCY) - 1,
          "tap model started before the switch slot reaches the tap");
    tap.start(switch_slot, 1'b1);
    window = longint'(1) << est_window;

    for (int j = 0; j < 40 && after < 3; j++) begin
      longint last = switch_slot + (longint'(j) + 1) * window - 1;
      tic_window_record record;
      wait_slot(last + 60);
      record = tap.record_of(j);
      check(record != null, $sformatf("tap model decided window %0d", j));
      if (record == null) break;
      poll_window(j, record, j > 0 ? tap.record_of(j - 1) : null, j > 1 ? tap.record_of(j - 2) : null);
      if (complete >= 0) after++;
      if (record.pass_complete[0]) complete = j;
    end
    check(complete >= 0, "acquisition pass of group 0 completed");
    if (complete < 0) return;

    // Estimates against the fixed-point solver and Table I
    begin
      tic_window_record record = tap.record_of(complete);
      longint msd[$];
      longint estimate[$];
      int clamps;
      bit solved;
      real worst = 0.0;
      for (int c = 0; c < channels; c++) msd.push_back(record.msd[c][0]);
      solved = cal_solve(msd, est_ref, sigma2, block_log2, recursive, estimate, clamps);
      check(solved, "solver has a result (B > 0)");
      note($sformatf("Experiment 1, fin 0.1 fs, N = 2^%0d, tone phase %0.3f rad", block_log2, phase
           ));
      note("  channel   true skew   Table I   ACQ_EST (RTL)   solver (testbench)");
      for (int m = 0; m < channels && solved; m++) begin
        real estimate_ts;
        rd(BaseAcqEst + 4 * m, data);
        estimate_ts = real'(int'($signed(data))) / Ts;
        check(longint'(int'($signed(data))) == estimate[m], $sformatf(
              "ACQ_EST[%0d] = %0d, the solver on the committed MSDs gives %0d",
              m,
              int'($signed(
                  data
              )),
              estimate[m]
              ));
        check(estimate_ts - table_one[m] <= Tolerance && table_one[m] - estimate_ts <= Tolerance,
              $sformatf(
              "ADC %0d estimate %0.4f Ts within %0.3f Ts of Table I (%0.4f)",
              m,
              estimate_ts,
              Tolerance,
              table_one[m]
              ));
        if (estimate_ts - table_one[m] > worst) worst = estimate_ts - table_one[m];
        if (table_one[m] - estimate_ts > worst) worst = table_one[m] - estimate_ts;
        note($sformatf(
             "  ADC %0d   %0.4f     %0.4f   %0.5f (%0d)   %0.5f (%0d)",
             m,
             skews[m],
             table_one[m],
             estimate_ts,
             int'($signed(
                 data
             )),
             real'(estimate[m]) / Ts,
             estimate[m]
             ));
      end
      note(
          $sformatf(
          "Experiment 1: largest distance from Table I %0.4f Ts (tolerance %0.3f)", worst, Tolerance
          ));

      // Split of the pass into codes and fine skews, checked after its landing
      for (int m = 0; m < channels && solved; m++) begin
        longint step = longint'(read_step[complete][m]);
        longint code = longint'(read_code[complete][m]);
        longint total = longint'(read_skew[complete][m]) + estimate[m];
        longint magnitude = total < 0 ? -total : total;
        longint moves = (magnitude + step / 2) / step;
        longint code_next;
        longint held;
        if (total < 0) moves = -moves;
        code_next = cal_clamp(code + moves, 0, 127);
        held = cal_clamp(total - (code_next - code) * step, -longint'(SKEW_LIMIT),
                         longint'(SKEW_LIMIT));
        if (m == est_ref) begin
          code_next = code;
          held = longint'(read_skew[complete][m]);
        end
        check(
            longint'(read_code[complete+1][m]) == code_next &&
                longint'(read_skew[complete+1][m]) == held,
            $sformatf(
            "channel %0d after the pass: code %0d skew %0d, the split gives %0d and %0d",
            m,
            read_code[complete+1][m],
            read_skew[complete+1][m],
            code_next,
            held
            ));
        check(longint'(pin_code[complete+1][m]) == code_next, $sformatf(
              "trim_code_o lane %0d = %0d after the landing", m, pin_code[complete+1][m]));
      end
      rd(ADDR_IRQ_STATUS, data);
      check(data[IrqAcqDone], "ACQ_DONE set after the landing of the only pass");
    end
  endtask
endclass

// 2. SPURS AFTER 2^17 FRAMES
class tic_test_cal_spurs extends tic_target_test;
  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name, bit dual_mode);
    super.new(test_name, vif, seed);
    dual = dual_mode;
    read_overrides();
    watchdog_cycles = longint'(frames) + 100000;
  endfunction

  virtual task body();
    real    freq  [GROUPS];
    real    worst;
    bit     ok;
    longint start;
    impairments(tic_frontend::noise_for_snr(ToneAmplitude, 60.0));
    spur_tones(freq);
    print_mismatch();
    hw_reset();
    enter_mode(dual);
    check_step_assumption();
    if (truth_og) load_truth_og();
    configure_cal(1);
    start = slot_now();
    run_frames(start, frames, "converging");
    measure_spurs("converged", 8192, worst, ok);
    if (budget) budget_lines(slot_now() - start);
    check_truth_loaded();
    for (int g = 0; g < groups; g++) print_channels(g);
    check(ok && worst <= SpurLimit, $sformatf(
          "spurs at or below %0.0f dBc after %0d frames (worst %0.2f dBc)", SpurLimit, frames, worst
          ));
    note($sformatf(
         "SUMMARY spurs %0d %s seed %0d tone0 %0.5f tone1 %0.5f frames %0d worst %0.2f",
         LANES,
         mode_name(),
         seed,
         freq[0],
         dual ? freq[1] : 0.0,
         frames,
         worst
         ));
  endtask
endclass

// 3. SKEW RMSE ON BAND-LIMITED GAUSSIAN INPUT
// The figure of the target uses the block's own estimate, (code - 64) x learned step + d. The
// residual, the sampling error that the front end leaves after trims and correction, is printed
// beside it.
class tic_test_cal_rmse extends tic_target_test;
  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name, bit dual_mode);
    super.new(test_name, vif, seed);
    dual = dual_mode;
    read_overrides();
    watchdog_cycles = longint'(frames) + 100000;
  endfunction

  virtual task body();
    longint start;
    longint held[GROUPS];
    longint held_residual[GROUPS];
    real at_target[GROUPS];
    real residual_at_target[GROUPS];
    real rmse[GROUPS];
    real residual[GROUPS];
    impairments(tic_frontend::noise_for_snr(GaussRms * $sqrt(2.0), 60.0));
    for (int g = 0; g < GROUPS; g++) env.fe.set_gauss(g, GaussRms, 0.2);
    print_mismatch();
    hw_reset();
    enter_mode(dual);
    check_step_assumption();
    if (truth_og) load_truth_og();
    configure_cal(1);
    start = slot_now();
    for (int g = 0; g < GROUPS; g++) begin
      held[g] = -1;
      held_residual[g] = -1;
      at_target[g] = -1.0;
      residual_at_target[g] = -1.0;
    end
    for (longint mark = 1 << 14; mark <= longint'(frames); mark += 1 << 14) begin
      trace_span(start, mark - (1 << 14), mark);
      wait_slot(start + mark);
      report_progress($sformatf("%0d frames", mark), rmse, residual);
      checkpoint(mark);
      for (int g = 0; g < groups; g++) begin
        if (rmse[g] > RmseTarget) held[g] = -1;
        else if (held[g] < 0) held[g] = mark;
        if (residual[g] > RmseTarget) held_residual[g] = -1;
        else if (held_residual[g] < 0) held_residual[g] = mark;
        if (mark == longint'(Frames)) begin
          at_target[g] = rmse[g];
          residual_at_target[g] = residual[g];
        end
      end
    end
    check_truth_loaded();
    for (int g = 0; g < groups; g++) begin
      print_channels(g);
      if (at_target[g] < 0.0) begin
        at_target[g] = rmse[g];
        residual_at_target[g] = residual[g];
      end
      check(at_target[g] <= RmseTarget, $sformatf(
            "group %0d (K = %0d): eq. (15) RMSE %0.5f Ts at 2^17 frames, target %0.3f Ts",
            g,
            channels,
            at_target[g],
            RmseTarget
            ));
      note($sformatf(
           "SUMMARY rmse %0d %s K %0d seed %0d group %0d at_2^17 %0.5f residual_at_2^17 %0.5f final %0.5f residual_final %0.5f frames %0d held_from %0d residual_held_from %0d",
           LANES,
           mode_name(),
           channels,
           seed,
           g,
           at_target[g],
           residual_at_target[g],
           rmse[g],
           residual[g],
           frames,
           held[g],
           held_residual[g]
           ));
    end
    note({"settings: ", settings_text()});
  endtask
endclass

// Context of the running mode, every lane
typedef struct {
  int code[LANES];
  int skew[LANES];
  int step[LANES];
} cal_context_t;

// 4. MODE SWITCH BACK
class tic_test_cal_switch_back extends tic_target_test;
  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name = "cal_switch_back");
    super.new(test_name, vif, seed);
    read_overrides();
    watchdog_cycles = 3 * longint'(frames) + 200000;
  endfunction

  task read_context(output cal_context_t values);
    bit [31:0] data;
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_TRIM_CODE + 4 * l, data);
      values.code[l] = int'(data);
      rd(BASE_SKEW + 4 * l, data);
      values.skew[l] = int'($signed(data));
      rd(BASE_TRIM_STEP + 4 * l, data);
      values.step[l] = int'(data);
    end
  endtask

  task compare_context(cal_context_t saved, string tag);
    cal_context_t now;
    int differ = 0;
    read_context(now);
    for (int l = 0; l < LANES; l++) begin
      if (now.code[l] != saved.code[l] || now.skew[l] != saved.skew[l] ||
            now.step[l] != saved.step[l]) begin
        differ++;
        note($sformatf(
             "%s lane %0d: code %0d skew %0d step %0d, saved %0d %0d %0d",
             tag,
             l,
             now.code[l],
             now.skew[l],
             now.step[l],
             saved.code[l],
             saved.skew[l],
             saved.step[l]
             ));
      end
    end
    check(differ == 0, $sformatf("%s: context resumed as saved (%0d lanes differ)", tag, differ));
  endtask

  // Largest power of two samples, at most 8192, that a group gives in a number of frames
  function int points_in(int frame_count);
    int points = 8192;
    while (points > frame_count * channels) points /= 2;
    return points;
  endfunction

  // The mode switched back to meets the spur target within 1,024 frames of the switch slot
  task returning_checks(longint switch_slot, string tag);
    int points = points_in(1024 - 8);
    longint span;
    real worst;
    bit ok;
    int flagged;
    measure_spurs({tag, "_first"}, points, worst, ok, 0);
    span = capture.first_edge - slot_edge(switch_slot) - longint'(LATENCY) +
        longint'(points) / longint'(channels);
    check(span <= 1024, $sformatf(
          "%s: the %0d-point capture ends %0d frames after the switch", tag, points, span));
    check(ok && worst <= SpurLimit, $sformatf(
          "%s: spurs at or below %0.0f dBc within 1,024 frames of the switch (worst %0.2f dBc)",
          tag,
          SpurLimit,
          worst
          ));
    note($sformatf(
         "SUMMARY switch_back %0d %s seed %0d points %0d frames_after_switch %0d worst %0.2f",
         LANES,
         tag,
         seed,
         points,
         span,
         worst
         ));
    measure_spurs({tag, "_8192"}, 8192, worst, ok, 0);
    check(ok && worst <= SpurLimit, $sformatf(
          "%s: spurs at or below %0.0f dBc on the next 8192 points (worst %0.2f dBc)",
          tag,
          SpurLimit,
          worst
          ));
    flagged = flagged_frames(switch_slot - 4, switch_slot + 40);
    check(flagged <= 8, $sformatf("%s: %0d frames flagged by the switch, at most 8", tag, flagged));
    note($sformatf("%s: %0d frames flagged", tag, flagged));
  endtask

  virtual task body();
    real freq[GROUPS];
    real worst;
    bit ok;
    longint switch_slot;
    lane_map_t dual_map;
    cal_context_t saved_single;
    impairments(tic_frontend::noise_for_snr(ToneAmplitude, 60.0));
    spur_tones(freq);
    print_mismatch();
    hw_reset();
    enter_mode(1'b0);
    check_step_assumption();
    configure_cal(1);
    run_frames(slot_now(), frames, "single converging");
    measure_spurs("single_converged", 8192, worst, ok);
    check(ok && worst <= SpurLimit, $sformatf("single mode converged (worst %0.2f dBc)", worst));

    // Away to dual-input mode, with the single-input context read while frozen
    freeze_wait(1);
    read_context(saved_single);
    dual_map = random_map();
    write_map(1, dual_map);
    switch_mode(1'b1, dual_map, switch_slot);
    freeze(0);
    run_frames(slot_now(), frames, "dual converging");
    measure_spurs("dual_converged", 8192, worst, ok);
    for (int g = 0; g < groups; g++) print_channels(g);
    check(ok && worst <= SpurLimit, $sformatf("dual mode converged (worst %0.2f dBc)", worst));

    // Back to single-input mode, frozen around the switch so the context compares exactly
    freeze_wait(1);
    switch_mode(1'b0, identity_map(), switch_slot);
    compare_context(saved_single, "single after switching back");
    freeze(0);
    returning_checks(switch_slot, "single_back");

    // Back to dual-input mode under full calibration
    switch_mode(1'b1, dual_map, switch_slot);
    returning_checks(switch_slot, "dual_back");
  endtask
endclass

// 5a. CORNER INPUTS AFTER CONVERGENCE
// Each corner input runs for 2^14 frames after convergence. While its windows fail qualification
// no offset, gain, skew or code may move: the working set, the codes and OG_COUNT are read before
// and after through APB, and the model's record of every window decided in between must show no
// loop, tracker or solver run on a failed window. The spurs are then measured frozen on the
// measurement tones, with the coefficients the corner left.
class tic_test_cal_corners extends tic_target_test;
  localparam int CornerFrames = 1 << 14;
  localparam int Corners = 6;
  localparam int Clipping = 5;
  real freq [GROUPS];
  real phase[GROUPS];

  // Working set of the running mode, every code and the loop counts, as read through APB
  typedef struct {
    int offset[LANES];
    int gain[LANES];
    int skew[LANES];
    int esq[LANES];
    int code[LANES];
    bit [31:0] og_count;
  } corner_state_t;

  function new(virtual tic_tb_if vif, longint unsigned seed, string test_name, bit dual_mode);
    super.new(test_name, vif, seed);
    dual = dual_mode;
    read_overrides();
    budget_from_model = 1;
    watchdog_cycles = longint'(frames) + 8 * longint'(CornerFrames) + 400000;
  endfunction

  function void measurement_tones();
    for (int g = 0; g < GROUPS; g++) begin
      env.fe.set_silence(g);
      env.fe.add_tone(g, ToneAmplitude, freq[g], phase[g]);
    end
    env.fe.burst_period = 0;
  endfunction

  function string corner_input(int corner, longint now);
    real half_step = 0.5 / real'(channels);
    real odd = half_step * real'(2 * int'($floor(0.1 / (2.0 * half_step))) + 1);
    for (int g = 0; g < GROUPS; g++) env.fe.set_silence(g);
    case (corner)
      0: begin
        for (int g = 0; g < GROUPS; g++) env.fe.add_tone(g, 1500.0, 1.0 / real'(channels), 0.4);
        return $sformatf("tone at fs/K = %0.5f fs", 1.0 / real'(channels));
      end
      1: begin
        for (int g = 0; g < GROUPS; g++) env.fe.add_tone(g, 1500.0, odd, 0.3);
        return $sformatf("tone at an odd multiple of fs/(2K), %0.5f fs", odd);
      end
      2: begin
        for (int g = 0; g < GROUPS; g++) env.fe.add_tone(g, 1500.0, 0.49, 0.2);
        return "tone near fs/2, 0.49 fs";
      end
      3: return "silence";
      4: begin
        for (int g = 0; g < GROUPS; g++) env.fe.set_white(g, GaussRms);
        return $sformatf("white noise only, %0.0f LSB rms", GaussRms);
      end
      default: begin
        measurement_tones();
        env.fe.burst_period = 1000;
        env.fe.burst_length = 24;
        env.fe.burst_gain   = 3.0;
        for (longint s = now + 300; s < now + longint'(CornerFrames); s += 700) begin
          env.fe.add_burst(slot_edge(s), 6, 3.0);
        end
        return "full-scale clipping bursts on the measurement tones";
      end
    endcase
  endfunction

  // Checks of which at least one must fail for the corner inputs that never qualify, by the
  // specification's Qualification section. The offset loop keeps the group mean of o at zero, so a
  // silent group still carries the converter's common offset, and where that is above 2 LSB its
  // power passes the floor and the window fails on the lag ratio of the noise instead.
  function bit [6:0] must_fail(int corner);
    case (corner)
      0: return 7'b0100000;
      1: return 7'b1000000;
      2: return 7'b0000110;
      3: return 7'b0001100;
      4: return 7'b0000100;
      default: return 7'b0000000;
    endcase
  endfunction

  task read_state(output corner_state_t state);
    bit [31:0] data;
    for (int l = 0; l < LANES; l++) begin
      state.offset[l] = 0;
      state.gain[l] = 0;
      state.skew[l] = 0;
      state.esq[l] = 0;
      rd(BASE_TRIM_CODE + 4 * l, data);
      state.code[l] = int'(data);
      if (l >= groups * channels) continue;
      rd(BASE_OFFSET + 4 * l, data);
      state.offset[l] = int'($signed(data));
      rd(BASE_GAIN + 4 * l, data);
      state.gain[l] = int'($signed(data));
      rd(BASE_SKEW + 4 * l, data);
      state.skew[l] = int'($signed(data));
      rd(BASE_ESQ + 4 * l, data);
      state.esq[l] = int'(data);
    end
    rd(ADDR_OG_COUNT, state.og_count);
  endtask

  function int state_moves(corner_state_t earlier, corner_state_t later, string tag);
    int moved = 0;
    for (int l = 0; l < LANES; l++) begin
      if (earlier.offset[l] != later.offset[l] || earlier.gain[l] != later.gain[l] ||
          earlier.skew[l] != later.skew[l] || earlier.esq[l] != later.esq[l] ||
          earlier.code[l] != later.code[l]) begin
        moved++;
        note($sformatf(
             "%s lane %0d: offset %0d to %0d, gain %0d to %0d, skew %0d to %0d, code %0d to %0d",
             tag,
             l,
             earlier.offset[l],
             later.offset[l],
             earlier.gain[l],
             later.gain[l],
             earlier.skew[l],
             later.skew[l],
             earlier.code[l],
             later.code[l]
             ));
      end
    end
    if (earlier.og_count != later.og_count) moved++;
    return moved;
  endfunction

  // Let the schedule of the window ending on slot last finish, with any event it requested
  task schedule_done(longint last);
    wait_slot(last + EVENT_EDGE + 4);
    wait_event_done(600);
  endtask

  // Hold the corner input until slot first + CornerFrames and check that nothing moves while its
  // windows fail
  task corner_still(int corner, longint first, string text);
    corner_state_t earlier;
    corner_state_t later;
    longint clean;
    longint last_seen = -1;
    int size;
    int failed = 0;
    int passed = 0;
    int wrong = 0;
    int runs;
    int accepted;
    int moved;
    bit [31:0] data;

    // The first window with only corner input starts a margin after the switch, because the
    // front end has already generated a few frames
    model_sync();
    runs = sb.model.loop_runs;
    size = 1 << sb.model.window.cfg.window_log2;
    clean = sb.model.window.last + 1;
    while (clean < first + 64) clean += longint'(size);
    schedule_done(clean - 1);
    model_sync();
    note($sformatf("corner %0d: %0d loop runs from slot %0d to the first window with only corner input",
                   corner, sb.model.loop_runs - runs, first));
    runs = sb.model.loop_runs;
    accepted = sb.model.auto_accepted;
    read_state(earlier);

    while (slot_now() < first + longint'(CornerFrames)) begin
      tic_window w;
      int decided = sb.model.decisions;
      while (sb.model.decisions == decided) begin
        wait_slots(16);
        model_sync();
      end
      w = sb.model.last_decision;
      if (w.first < clean || w.last == last_seen) continue;
      last_seen = w.last;
      for (int g = 0; g < groups; g++) begin
        if (w.passed[g]) passed++;
        else begin
          failed++;
          if (w.loops_ran[g] || w.tracker_ran[g] || w.solved[g]) wrong++;
        end
      end
    end
    schedule_done(last_seen);
    read_state(later);
    rd(AddrQualStatus, data);
    model_sync();
    runs = sb.model.loop_runs - runs;
    accepted = sb.model.auto_accepted - accepted;
    moved = state_moves(earlier, later, $sformatf("corner %0d", corner));
    note($sformatf(
         "corner %0d: %0d group windows failed and %0d passed from slot %0d, %0d loop runs, %0d automatic events, %0d lanes moved, QUAL_STATUS %04h",
         corner,
         failed,
         passed,
         clean,
         runs,
         accepted,
         moved,
         data[15:0]
         ));
    check(wrong == 0, $sformatf(
          "corner %0d (%s): the model runs no loop, tracker or solver on a failed window (%0d did)",
          corner,
          text,
          wrong
          ));
    check(failed + passed > 0, $sformatf("corner %0d: windows decided during the corner", corner));
    if (corner != Clipping) begin
      check(passed == 0, $sformatf(
            "corner %0d (%s): every window fails qualification (%0d passed)", corner, text, passed
            ));
      for (int g = 0; g < groups; g++)
      check((data[8*g+:7] & must_fail(corner)) != 0, $sformatf(
            "corner %0d (%s): group %0d fails one of the checks %07b (QUAL_STATUS reasons %07b)",
            corner,
            text,
            g,
            must_fail(
                corner
            ),
            data[8*g+:7]
            ));
    end
    if (passed == 0) begin
      check(runs == 0 && accepted == 0, $sformatf(
            "corner %0d: the model ran no loop (%0d) and accepted no event (%0d)",
            corner,
            runs,
            accepted
            ));
      check(moved == 0, $sformatf(
            "corner %0d (%s): working set, codes and OG_COUNT unchanged while every window fails (%0d moved)",
            corner,
            text,
            moved
            ));
    end
  endtask

  virtual task body();
    real worst;
    real rmse[GROUPS];
    real residual[GROUPS];
    bit ok;
    real baseline[GROUPS][$];
    bit [31:0] data;
    longint start;
    impairments(tic_frontend::noise_for_snr(ToneAmplitude, 60.0));
    spur_tones(freq);
    for (int g = 0; g < GROUPS; g++) phase[g] = env.fe.tones[g][0].phase;
    print_mismatch();
    hw_reset();
    enter_mode(dual);
    if (truth_og) load_truth_og();
    configure_cal(1);
    start = slot_now();
    run_frames(start, frames, "converging");
    check_truth_loaded();
    freeze_wait(1);
    for (int g = 0; g < groups; g++) begin
      int code[$];
      int skew[$];
      read_totals(g, baseline[g], code, skew);
    end
    measure_spurs("baseline", 8192, worst, ok);
    check(ok && worst <= SpurLimit, $sformatf(
          "converged before the corner cases (worst %0.2f dBc)", worst));
    freeze(0);

    for (int corner = 0; corner < Corners; corner++) begin
      string  text;
      real    move = 0.0;
      longint first;
      wr(ADDR_IRQ_STATUS, 32'hFF);
      first = slot_now();
      text  = corner_input(corner, first);
      note($sformatf("corner %0d: %s for %0d frames", corner, text, CornerFrames));
      corner_still(corner, first, text);
      report_progress($sformatf("corner %0d end", corner), rmse, residual);
      rd(ADDR_IRQ_STATUS, data);
      note($sformatf(
           "corner %0d: IRQ_STATUS %08h (QUAL_LOSS %0b%0b, EST_RANGE %0d, TRIM_RAIL %0d)",
           corner,
           data,
           data[1],
           data[0],
           data[2],
           data[3]
           ));
      freeze_wait(1);
      for (int g = 0; g < groups; g++) begin
        real total[$];
        int  code [$];
        int  skew [$];
        read_totals(g, total, code, skew);
        for (int c = 0; c < channels; c++) begin
          real delta = total[c] - baseline[g][c];
          if (delta < 0.0) delta = -delta;
          if (delta > move) move = delta;
        end
        baseline[g] = total;
      end
      measurement_tones();
      if (budget) budget_lines(slot_now() - start);
      measure_spurs($sformatf("corner%0d", corner), 8192, worst, ok);
      check(ok && worst <= SpurLimit, $sformatf(
            "corner %0d (%s): spurs at or below %0.0f dBc afterwards (worst %0.2f dBc)",
            corner,
            text,
            SpurLimit,
            worst
            ));
      note($sformatf(
           "SUMMARY corner %0d %s seed %0d corner %0d move %0.5f worst %0.2f",
           LANES,
           mode_name(),
           seed,
           corner,
           move,
           worst
           ));
      freeze(0);
      wait_slots(2048);
    end
  endtask
endclass

// 5b. MODE SWITCH AND CALIBRATION RESET IN MID-CONVERGENCE
class tic_test_cal_midway extends tic_test_cal_switch_back;
  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new(vif, seed, "cal_midway");
    watchdog_cycles = 3 * longint'(frames) + 300000;
  endfunction

  virtual task body();
    real freq[GROUPS];
    real worst;
    bit ok;
    longint switch_slot;
    lane_map_t dual_map;
    cal_context_t saved_dual;
    bit [31:0] data;
    impairments(tic_frontend::noise_for_snr(ToneAmplitude, 60.0));
    spur_tones(freq);
    print_mismatch();
    hw_reset();
    dual_map = random_map();
    write_map(1, dual_map);
    switch_mode(1'b1, dual_map, switch_slot);
    configure_cal(1);
    run_frames(slot_now(), frames, "dual converging");
    measure_spurs("dual_converged", 8192, worst, ok);
    check(ok && worst <= SpurLimit, $sformatf("dual mode converged (worst %0.2f dBc)", worst));
    freeze_wait(1);
    read_context(saved_dual);
    switch_mode(1'b0, identity_map(), switch_slot);
    freeze(0);

    // Single-input mode into its acquisition, then away in the middle of it
    for (int i = 0; i < 128; i++) begin
      wait_slots(512);
      rd(AddrEstStatus, data);
      if (data[1:0] == 2'd1 && data[7:4] >= 4'd1) break;
    end
    note($sformatf(
         "single mode left in mid-convergence: EST_STATUS %08h (state %0d, passes %0d)",
         data,
         data[1:0],
         data[7:4]
         ));
    check(data[1:0] == 2'd1, "single mode in acquisition when switched away");
    switch_mode(1'b1, dual_map, switch_slot);
    compare_context(saved_dual, "dual after a switch in mid-convergence");
    returning_checks(switch_slot, "dual_back_midway");

    // Single-input mode resumed, and a calibration reset in the middle of its convergence
    switch_mode(1'b0, identity_map(), switch_slot);
    wait_slots(1 << 13);
    rd(AddrEstStatus, data);
    note($sformatf("calibration reset at EST_STATUS %08h", data));
    wr(ADDR_CTRL, 32'h2);
    for (int i = 0; i < 100; i++) begin
      wait_slots(4);
      rd(ADDR_STATUS, data);
      if (!data[4]) break;
    end
    wait_slots(8);
    for (int l = 0; l < LANES; l++) begin
      rd_expect(BASE_TRIM_CODE + 4 * l, 32'd64);
      rd_expect(BASE_SKEW + 4 * l, 32'd0);
      rd_expect(BASE_TRIM_STEP + 4 * l, 32'(STEP_RESET));
    end
    rd(AddrEstStatus, data);
    check(data[1:0] == 2'd0 && data[7:4] == 4'd0, $sformatf(
          "EST_STATUS %08h after the calibration reset: SETTLE, no passes", data));
    run_frames(slot_now(), frames, "single after the calibration reset");
    measure_spurs("single_after_reset", 8192, worst, ok);
    check(ok && worst <= SpurLimit, $sformatf(
          "single mode reconverged within %0d frames of the calibration reset (worst %0.2f dBc)",
          frames,
          worst
          ));

    // The calibration reset left the dual-input context alone
    switch_mode(1'b1, dual_map, switch_slot);
    returning_checks(switch_slot, "dual_back_after_reset");
  endtask
endclass

// 6. CAPTURE BUFFER
class tic_test_cal_capture extends tic_target_test;
  tic_slot_recorder recorder;
  longint map_slots[$];
  lane_map_t maps[$];
  int done_checked;

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("cal_capture", vif, seed);
    watchdog_cycles = 400000;
    done_checked = 0;
  endfunction

  function lane_map_t map_at(longint slot);
    lane_map_t found = identity_map();
    foreach (map_slots[i]) if (map_slots[i] <= slot) found = maps[i];
    return found;
  endfunction

  function int words();
    return LANES / 2;
  endfunction

  // Word w of a stored slot as the specification lays it out
  function bit [31:0] expected_word(longint slot, bit source, int w);
    logic [TDATA_W-1:0] data = '0;
    logic [63:0] user = '0;
    if (source == 0) begin
      if (!recorder.out_valid.exists(slot) || !recorder.out_valid[slot]) return 0;
      data = recorder.out_data[slot];
      user = 64'(recorder.out_user[slot]);
    end else begin
      lane_map_t slot_map = map_at(slot);
      if (!recorder.in_valid.exists(slot) || !recorder.in_valid[slot]) return 0;
      for (int l = 0; l < LANES; l++) begin
        int   p = int'(slot_map[l]);
        adc_t x = recorder.in_sample[slot][p];
        data[l*SAMPLE_W+:SAMPLE_W] = {x, 4'b0};
        user[l] = recorder.in_ovr[slot][p] || x == ADC_MIN || x == ADC_MAX;
      end
    end
    if (w < words()) return data[w*32+:32];
    if (w == 16) return user[31:0];
    return user[63:32];
  endfunction

  function bit word_mapped(int w);
    return w < words() || w == 16 || (w == 17 && LANES > 30);
  endfunction

  task arm(bit source, bit at_sync, output longint first);
    longint sync_slot = -1;
    if (at_sync) sync_in(40, sync_slot);
    wr(AddrCaptureCtrl, {29'b0, source, at_sync, 1'b1});
    first = last_apb_slot() + 1;
    if (at_sync) begin
      check(sync_slot >= first, "capture sync after the arming write");
      first = sync_slot;
    end
  endtask

  // Compare the stored frames with what the pins carried
  task read_back(longint first, bit source, string tag);
    bit [31:0] data;
    int wrong = 0;
    for (int f = 0; f < CaptureFrames; f++) begin
      for (int w = 0; w < 18; w++) begin
        bit [31:0] want;
        if (!word_mapped(w)) continue;
        rd(BaseCapture + 128 * f + 4 * w, data);
        want = expected_word(first + longint'(f), source, w);
        if (data != want) begin
          wrong++;
          if (wrong <= 10)
            $display(
                "[CHECK] %s frame %0d (slot %0d) word %0d: %08h, pins give %08h",
                tag,
                f,
                first + longint'(f),
                w,
                data,
                want
            );
        end
      end
    end
    check(wrong == 0, $sformatf(
          "%s: all %0d frames equal what the pins carried (%0d words differ)",
          tag,
          CaptureFrames,
          wrong
          ));
    note($sformatf(
         "%s: slots %0d to %0d read back, %0d words differ",
         tag,
         first,
         first + longint'(CaptureFrames) - 1,
         wrong
         ));
  endtask

  // Refusals while running, DONE and CAPTURE_DONE timing, read-back, range errors
  task one_capture(bit source, bit at_sync, string tag, bit with_switch = 0,
                   bit with_cal_reset = 0);
    longint first;
    longint last;
    longint done_edge;
    longint switch_slot;
    bit [31:0] data;
    arm(source, at_sync, first);
    last = first + longint'(CaptureFrames) - 1;
    rd(AddrCaptureCtrl, data);
    check(data[0] && !data[8], $sformatf(
          "%s: ARM reads 1 and DONE 0 while running (%08h)", tag, data));
    rd(BaseCapture, data, 1);
    rd(BaseCapture + 128 * 255 + 4 * 16, data, 1);

    // Refused re-arm with the other source, which must change nothing
    wr(ADDR_ERR, 32'h3F);
    wr(AddrCaptureCtrl, {29'b0, !source, 1'b0, 1'b1});
    rd(ADDR_ERR, data);
    check(data[ErrCaptureRefused], $sformatf("%s: CAPTURE_REFUSED for a write while running", tag));
    wr(ADDR_ERR, 32'(1 << ErrCaptureRefused));

    if (with_switch) begin
      lane_map_t new_map = random_map();
      bit to_dual = !dual;
      write_map(int'(to_dual), new_map);
      wait_slot(first + 60);
      switch_mode(to_dual, new_map, switch_slot);
      map_slots.push_back(switch_slot);
      maps.push_back(new_map);
      check(switch_slot < last, $sformatf(
            "%s: mode switch on slot %0d inside the capture", tag, switch_slot));
    end
    if (with_cal_reset) begin
      wait_slot(first + 120);
      wr(ADDR_CTRL, 32'h2);
    end

    // DONE at edge n_last + 16, with CAPTURE_DONE
    done_edge = slot_edge(last + 16);
    if (edge_now() < done_edge - 6) begin
      wr(ADDR_IRQ_STATUS, 32'(1 << IrqCaptureDone));
      rd_at(AddrCaptureCtrl, done_edge, data);
      check(!data[8], $sformatf("%s: DONE still 0 in a read completing at edge n_last + 16", tag));
      rd(ADDR_IRQ_STATUS, data);
      check(env.apb.last_edge > done_edge && data[IrqCaptureDone], $sformatf(
            "%s: CAPTURE_DONE set at edge n_last + 16 (IRQ_STATUS %08h)", tag, data));
      rd(AddrCaptureCtrl, data);
      check(data[8] && !data[0], $sformatf(
            "%s: DONE 1 and ARM 0 after the capture (%08h)", tag, data));
      done_checked++;
    end else begin
      wait_edge(done_edge + 2);
      rd(AddrCaptureCtrl, data);
      check(data[8], $sformatf("%s: DONE after the capture (%08h)", tag, data));
    end

    read_back(first, source, tag);
    for (int w = 0; w < 32; w++) begin
      if (!word_mapped(w)) rd(BaseCapture + 128 * 17 + 4 * w, data, 1);
    end
    rd('hC000, data, 1);
    wr(ADDR_IRQ_STATUS, 32'(1 << IrqCaptureDone));
    rd(ADDR_IRQ_STATUS, data);
    check(!data[IrqCaptureDone], $sformatf("%s: CAPTURE_DONE cleared by W1C", tag));
  endtask

  virtual task body();
    bit [31:0] data;
    longint first;
    longint switch_slot;
    recorder = new();
    env.mon.add_listener(recorder);
    default_traffic();
    env.fe.add_tone(0, 2300.0, 0.0517, 0.0);
    env.traffic.gap_chance = 0.02;
    env.traffic.gap_max = 3;
    hw_reset();
    recorder.slot0_edge = sb.model.slot0_edge;
    recorder.enable = 1;
    map_slots.push_back(0);
    maps.push_back(identity_map());
    rd_expect(AddrCaptureCtrl, 32'h0);

    one_capture(0, 0, "single, output, by register");
    one_capture(1, 1, "single, input, at sync");
    one_capture(1, 0, "input across a switch to dual", 1);
    one_capture(0, 1, "dual, output, at sync, calibration reset inside", 0, 1);
    one_capture(1, 1, "dual, input, at sync");
    one_capture(0, 0, "output across a switch to single", 1);

    // Arming clears DONE
    rd(AddrCaptureCtrl, data);
    check(data[8], "DONE before re-arming");
    arm(0, 0, first);
    rd(AddrCaptureCtrl, data);
    check(!data[8] && data[0], $sformatf("arming cleared DONE (%08h)", data));

    // Hardware reset in mid-capture stops it and clears DONE
    wait_slots(100);
    recorder.enable = 0;
    hw_reset();
    recorder.clear();
    recorder.slot0_edge = sb.model.slot0_edge;
    recorder.enable = 1;
    map_slots.delete();
    maps.delete();
    map_slots.push_back(0);
    maps.push_back(identity_map());
    dual = 0;
    rd(AddrCaptureCtrl, data);
    check(data == 0, $sformatf("CAPTURE_CTRL %08h after hardware reset in mid-capture", data));
    wait_slots(300);
    rd(AddrCaptureCtrl, data);
    check(data == 0, $sformatf("no capture completes after the reset (%08h)", data));
    rd(BaseCapture, data, 1);
    one_capture(0, 0, "after hardware reset");
    hw_reset();
    rd(AddrCaptureCtrl, data);
    check(data == 0, $sformatf("hardware reset clears DONE (%08h)", data));
    check(done_checked >= 5, $sformatf("DONE timing checked on %0d captures", done_checked));
  endtask
endclass

// 7. INTERRUPTS
class tic_test_cal_irq extends tic_target_test;
  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("cal_irq", vif, seed);
    watchdog_cycles = 400000;
  endfunction

  // irq_o two edges after the last write against the status and enable registers
  task check_pin(string tag);
    bit [31:0] status;
    bit [31:0] enable;
    rd(ADDR_IRQ_STATUS, status);
    rd(ADDR_IRQ_ENABLE, enable);
    wait_slots(2);
    check(env.mon.last.irq === |(status[7:0] & enable[7:0]), $sformatf(
          "%s: irq_o %0b with IRQ_STATUS %02h and IRQ_ENABLE %02h",
          tag,
          env.mon.last.irq,
          status[7:0],
          enable[7:0]
          ));
  endtask

  // A source that is set: enable, disable, write 0, write 1 to clear
  task exercise(int source, string tag);
    bit [31:0] data;
    rd(ADDR_IRQ_STATUS, data);
    check(data[source], $sformatf("%s sets IRQ_STATUS bit %0d (%02h)", tag, source, data[7:0]));
    note($sformatf("%s: IRQ_STATUS %02h", tag, data[7:0]));
    wr(ADDR_IRQ_ENABLE, 32'(1 << source));
    wait_slots(2);
    check(env.mon.last.irq === 1'b1, $sformatf("%s: irq_o high with its enable", tag));
    wr(ADDR_IRQ_ENABLE, 32'(~(1 << source) & 'hFF));
    wait_slots(2);
    check_pin({tag, ", enable cleared"});
    wr(ADDR_IRQ_ENABLE, 32'(1 << source));
    wr(ADDR_IRQ_STATUS, 0);
    rd(ADDR_IRQ_STATUS, data);
    check(data[source], $sformatf("%s: writing 0 to the bit keeps it", tag));
    wr(ADDR_IRQ_STATUS, 32'(1 << source));
    rd(ADDR_IRQ_STATUS, data);
    check(!data[source], $sformatf("%s: W1C clears the bit", tag));
    wait_slots(2);
    check(env.mon.last.irq === 1'b0, $sformatf("%s: irq_o low after the clear", tag));
    wr(ADDR_IRQ_ENABLE, 0);
  endtask

  task wait_irq(int source, int limit, string tag);
    bit [31:0] data;
    for (int i = 0; i < limit; i++) begin
      rd(ADDR_IRQ_STATUS, data);
      if (data[source]) break;
      wait_slots(256);
    end
    check(data[source], $sformatf("%s set within %0d x 256 slots", tag, limit));
  endtask

  virtual task body();
    bit [31:0] data;
    longint first;
    real freq = 0.1;

    // Group 0: channel 2 far beyond the trim and digital range. Group 1: ordinary skews.
    env.fe.randomize_mismatch(0.02, 0.0, 0.0, 0.0);
    env.fe.skew[2] = 0.22;
    env.fe.add_tone(0, ToneAmplitude, freq, 0.0);
    env.fe.add_tone(1, ToneAmplitude, 0.13, 0.5);
    env.fe.noise_rms = 0.5;
    hw_reset();
    wr(ADDR_IRQ_ENABLE, 0);
    wr(ADDR_IRQ_STATUS, 32'hFF);
    check_pin("after reset");

    // PATTERN
    env.traffic.source = TRAFFIC_RAMP;
    wr(ADDR_PATTERN, 32'd1);
    wait_slots(8);
    env.traffic.inject_error(slot_edge(slot_now() + 4), LANES'(1));
    wait_slots(12);
    exercise(IrqPattern, "PATTERN");
    wr(ADDR_PATTERN, 32'd0);
    wr(ADDR_PATTERN_ERR, all_lanes());
    env.traffic.source = TRAFFIC_FRONTEND;

    // SWITCH_DONE, into dual-input mode with the identity map
    enter_mode(1'b1, 1'b0);
    wait_slots(16);
    exercise(IrqSwitchDone, "SWITCH_DONE");

    // Acquisition with an estimate beyond the range: EST_RANGE, TRIM_RAIL, then ACQ_DONE
    est_window  = 8;
    block_log2  = 10;
    acq_passes  = 1;
    acq_settled = 2;
    configure_cal(1);
    wait_irq(IrqAcqDone, 200, "ACQ_DONE");
    freeze_wait(1);
    rd(BaseAcqEst + 4 * 2, data);
    note($sformatf(
         "channel 2 estimate %0.4f Ts against a true skew of 0.22 Ts",
         real'(int'($signed(
             data
         ))) / Ts
         ));
    rd(BASE_TRIM_CODE + 4 * 2, data);
    check(data == 127, $sformatf("channel 2 code at the rail (%0d)", data));
    exercise(IrqEstRange, "EST_RANGE");
    exercise(IrqTrimRail, "TRIM_RAIL");
    exercise(IrqAcqDone, "ACQ_DONE");
    freeze(0);

    // TRIM_RAIL from tracking, whose steps keep pushing channel 2 past code 127
    wait_irq(IrqTrimRail, 200, "TRIM_RAIL from a tracking step");
    rd(BASE_TRIM_CODE + 4 * 2, data);
    check(data == 127, $sformatf("channel 2 code still at the rail (%0d)", data));
    exercise(IrqTrimRail, "TRIM_RAIL from tracking");

    // QUAL_LOSS0 and QUAL_LOSS1: each group silenced after qualifying windows
    for (int g = 0; g < 2; g++) begin
      rd(AddrQualStatus, data);
      check(data[7] && data[15], $sformatf(
            "both groups qualified before silencing group %0d (%04h)", g, data[15:0]));
      env.fe.set_silence(g);
      wait_irq(g == 0 ? IrqQualLoss0 : IrqQualLoss1, 8, $sformatf("QUAL_LOSS%0d", g));
      rd(ADDR_IRQ_STATUS, data);
      check(!data[g==0?IrqQualLoss1 : IrqQualLoss0], $sformatf(
            "only group %0d lost qualification (%02h)", g, data[7:0]));
      exercise(g == 0 ? IrqQualLoss0 : IrqQualLoss1, $sformatf("QUAL_LOSS%0d", g));
      wait_slots(1024);
      rd(ADDR_IRQ_STATUS, data);
      check(!data[g==0?IrqQualLoss0 : IrqQualLoss1], $sformatf(
            "QUAL_LOSS%0d not set again while the group keeps failing", g));
      env.fe.add_tone(g, ToneAmplitude, g == 0 ? freq : 0.13, 0.5);
      wait_slots(1024);
    end

    // CAPTURE_DONE
    wr(AddrCaptureCtrl, 32'h1);
    first = last_apb_slot() + 1;
    wait_slot(first + longint'(CaptureFrames) + 20);
    exercise(IrqCaptureDone, "CAPTURE_DONE");

    // Several sources under one enable mask, cleared one by one
    wr(AddrCaptureCtrl, 32'h1);
    wait_slots(300);
    env.fe.set_silence(0);
    wait_irq(IrqQualLoss0, 8, "QUAL_LOSS0 again");
    wr(ADDR_IRQ_ENABLE, 32'hFF);
    check_pin("two sources enabled");
    wr(ADDR_IRQ_STATUS, 32'(1 << IrqCaptureDone));
    check_pin("one source left");
    wr(ADDR_IRQ_STATUS, 32'hFF);
    check_pin("all cleared");
    rd(ADDR_IRQ_STATUS, data);
    note($sformatf("IRQ_STATUS at the end %02h", data[7:0]));
    rd(ADDR_ERR, data);
    note($sformatf("ERR at the end %02h", data[7:0]));
    wr(ADDR_IRQ_ENABLE, 0);
  endtask
endclass

// 8. CUT ACQUISITION PASS
// A pass whose solve is done is cut before its event by a mode switch, a calibration reset, a
// skew load or a reference change. Its event must be dropped, and the estimators and bank mode of
// the new generation are read back through snapshots for the scoreboard.
class tic_test_pass_cut extends tic_cal_test;
  localparam int BetaK = 6;
  localparam int BlockLog2 = 7;
  int est_ref;
  int rounds;
  int cuts;  // kinds to place, one bit each
  int cut_count[4];

  function new(virtual tic_tb_if vif, longint unsigned seed);
    super.new("pass_cut", vif, seed);
    watchdog_cycles = 1500000;
    est_ref = 0;
    rounds = (LANES > 8) ? 1 : 2;
    cuts = 15;
    void'($value$plusargs("CUTS=%d", cuts));
    foreach (cut_count[kind]) cut_count[kind] = 0;
  endfunction

  function string cut_name(int kind);
    case (kind)
      0: return "mode switch";
      1: return "calibration reset";
      2: return "skew load";
      default: return "reference change";
    endcase
  endfunction

  function bit [31:0] est_ctrl(int ref_channel);
    return {7'b0, 1'b1, 3'b0, 5'(ref_channel), 3'b0, 5'(BlockLog2), 2'b0, 5'(BetaK), 1'b0};
  endfunction

  // Staging skews copied from the working set, so that the load leaves the corrector as it is
  task stage_present_skews();
    bit [31:0] data;
    for (int l = 0; l < LANES; l++) begin
      rd(BASE_SKEW + 4 * l, data);
      wr(BASE_SKEW_STAGE + 4 * l, data);
    end
  endtask

  // A decision of the running mode that completes a pass while no event or request is waiting,
  // so that a cut written now is taken well before the event request
  task wait_solved(output longint last, output bit found);
    found = 0;
    last  = -1;
    for (int i = 0; i < 80 && !found; i++) begin
      tic_window w;

      // Passes that were not cut land meanwhile, so acquisition can run out of passes
      if (sb.model.seq[sb.model.mode][0].state == SEQ_TRACK && !sb.model.cal_pending) begin
        note("acquisition done, calibration reset to start it again");
        wr(ADDR_CTRL, 32'h2);
      end
      wait_decisions(1);
      w = sb.model.last_decision;
      if (w.mode != sb.model.mode || !(w.solved[0] || w.solved[1])) continue;
      if (sb.model.event_busy || sb.model.cal_pending || sb.model.apply_pending ||
          sb.model.switch_pending)
        continue;
      if (slot_now() + 64 > w.last + EVENT_EDGE) continue;
      last  = w.last;
      found = 1;
    end
  endtask

  task wait_cal_taken(int limit);
    model_sync();
    for (int i = 0; i < limit && sb.model.cal_pending; i++) begin
      @(vif.drv_cb);
      model_sync();
    end
    check(!sb.model.cal_pending, "calibration reset taken in time");
  endtask

  // The cut itself, written a few slots after the read point. Returns the slot that advances
  // the generation.
  task cut(int kind, output longint taken);
    longint e = slot_edge(slot_now() + longint'(rng.range(6, 30)));
    case (kind)
      0: begin
        wr_at(ADDR_MODE, {30'b0, 1'b0, 1'(1 - sb.model.mode)}, e);
        wait_switch_taken(100);
        taken = sb.model.commits[$].slot;
        env.fe.set_mode(1'(sb.model.mode), identity_map());
      end
      1: begin
        wr_at(ADDR_CTRL, 32'h2, e);
        wait_cal_taken(100);
        taken = sb.model.strobe_slots[$];
      end
      2: begin
        wr_at(ADDR_CTRL, 32'h1, e);
        wr(ADDR_APPLY, 32'h4);
        wait_apply_taken(100);
        taken = sb.model.commits[$].slot;
        freeze(0);
      end
      default: begin
        int k_size = channels();
        int ref_channel = (est_ref % k_size + rng.range(1, k_size - 1)) % k_size;
        wr_at(ADDR_EST_CTRL, est_ctrl(ref_channel), e);
        est_ref = ref_channel;
        taken   = last_apb_slot() + 1;
      end
    endcase
  endtask

  task cut_case(int kind);
    longint last;
    longint request;
    longint taken;
    longint window_slots;
    longint own_edge = -1;
    int strobes = 0;
    bit found;
    bit [31:0] data;
    longint value[6][LANES];

    if (kind == 2) stage_present_skews();
    wr(ADDR_ERR, 32'h3F);
    wait_solved(last, found);
    if (!found) begin
      check(0, $sformatf("a pass completes for the %s case within 80 windows", cut_name(kind)));
      return;
    end
    request = last + EVENT_EDGE;
    window_slots = longint'(1) << sb.model.window.cfg.window_log2;
    flags.clear();
    cut(kind, taken);
    if (kind <= 1) own_edge = slot_edge(taken) + 1;
    check(taken < request - 1, $sformatf(
          "%s taken on slot E + %0d, before the event request at E + %0d",
          cut_name(
              kind
          ),
          taken - last,
          EVENT_EDGE
          ));
    note($sformatf(
         "%s cuts the pass decided at E = %0d, taken on slot E + %0d",
         cut_name(
             kind
         ),
         last,
         taken - last
         ));
    cut_count[kind]++;

    // The event of the old generation is dropped and nothing of it is strobed
    wait_slot(request + 2);
    rd(ADDR_ERR, data);
    check(data[ERR_AUTO_DROPPED] && sb.model.err[ERR_AUTO_DROPPED], $sformatf(
          "%s: the pass's event is dropped (ERR %02h, model %02h)",
          cut_name(
              kind
          ),
          data[5:0],
          sb.model.err
          ));
    wait_slot(request + window_slots);
    foreach (flags.strobe_edges[i]) if (flags.strobe_edges[i] != own_edge) strobes++;
    check(strobes == 0, $sformatf(
          "%s: no strobe but the cut's own up to E + %0d (%0d seen)",
          cut_name(
              kind
          ),
          EVENT_EDGE + window_slots,
          strobes
          ));

    // Estimators of the new generation after the window that a stray repeat clear would hit,
    // and after the one behind it
    for (int i = 0; i < 2; i++) begin
      if (i == 0) wait_window_after(request);
      else wait_decisions(1);
      snapshot_all(value);
      read_plane_status();
    end
  endtask

  virtual task body();
    int order[4] = '{0, 1, 2, 3};
    env.fe.randomize_mismatch(0.02, 0.015, 8.0, 0.1);
    env.fe.noise_rms = 1.0;
    tone_inputs(1500.0);
    env.traffic.sync_period = 0;
    hw_reset();
    wr(ADDR_ACQ_SETTLED, 2);
    wr(ADDR_ACQ_PASSES, 15);
    wr(ADDR_EST_CTRL, est_ctrl(est_ref));
    for (int round = 0; round < rounds; round++) begin
      for (int i = 3; i > 0; i--) begin
        int j = rng.range(0, i);
        int t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
      foreach (order[i]) if (cuts[order[i]]) cut_case(order[i]);
    end
    foreach (cut_count[kind])
      check(cut_count[kind] == (cuts[kind] ? rounds : 0), $sformatf(
            "%s placed in %0d of %0d rounds", cut_name(kind), cut_count[kind], rounds));
  endtask
endclass

// FACTORY
function automatic tic_test cal_test_for(string name, virtual tic_tb_if vif, longint unsigned seed);
  case (name)
    "cal_experiment1": begin
      tic_test_cal_experiment1 t = new(vif, seed);
      return t;
    end
    "pass_cut": begin
      tic_test_pass_cut t = new(vif, seed);
      return t;
    end
    "cal_spurs_single", "cal_spurs_dual": begin
      tic_test_cal_spurs t = new(vif, seed, name, name == "cal_spurs_dual");
      return t;
    end
    "cal_rmse_single", "cal_rmse_dual": begin
      tic_test_cal_rmse t = new(vif, seed, name, name == "cal_rmse_dual");
      return t;
    end
    "cal_switch_back": begin
      tic_test_cal_switch_back t = new(vif, seed);
      return t;
    end
    "cal_corners_single", "cal_corners_dual": begin
      tic_test_cal_corners t = new(vif, seed, name, name == "cal_corners_dual");
      return t;
    end
    "cal_midway": begin
      tic_test_cal_midway t = new(vif, seed);
      return t;
    end
    "cal_capture": begin
      tic_test_cal_capture t = new(vif, seed);
      return t;
    end
    "cal_irq": begin
      tic_test_cal_irq t = new(vif, seed);
      return t;
    end
    default: return null;
  endcase
endfunction
