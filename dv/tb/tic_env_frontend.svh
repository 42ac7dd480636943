// CONVERTER FRONT END

// Behavioral model of the M sub-ADCs. Physical lane p converts its input at
//   t = K n + c + skew[p] - (code[p] - 64) step_nominal (1 + step_error[p])   (in Ts)
// where n is the frame number and c the channel that the current mode's lane map puts on lane p,
// then returns x = round(gain[p] s(t) + offset[p] + noise) clipped to -2048..2047 with the
// overrange bit set when it clips. Ts is the sample period of the input (fs = K x frame rate).
//
// The code of lane p follows trim_code_o: watch() is given the pins of every edge, and a strobe
// seen at edge k (trim_update sampled high) lands on slot k + settle, which is the landing slot
// n + 1 + S of strobe slot n = k - 1. The test keeps settle equal to TRIM_CTRL.SETTLE.
// The lane map (map[l] = physical lane of logical lane l) and the mode are set by the test,
// directly or scheduled on the slot at which the block switches.
//
// Inputs, per group g (group 1 only in dual-input mode):
//   SRC_TONES   sum of cosines, amplitude in LSB, frequency as a fraction of fs, phase in rad
//   SRC_GAUSS   Gaussian noise flat to a band (fraction of fs) with a given rms
//   SRC_WHITE   white Gaussian noise, drawn fresh at every instant
//   SRC_SILENCE zero
// noise_rms adds white converter noise per conversion. Clipping bursts scale the input of every
// group by a gain over a range of slots, and a scheduled input change replaces the input of a group
// from its slot on. A drift ramps skew[p] by drift_rate[p] Ts on every slot
// from drift_first to drift_last (none by default). effective_skew(p) and channel_skew(l) give the
// sampling error left after the landed codes, which is what the block's skew estimates should
// approach.
//
// Band-limited noise: white Gaussian noise at rate fs through a 193-tap Kaiser lowpass (beta 8.6,
// cutoff at the band edge, -6 dB there, scaled to unit power gain), then evaluated at each skewed
// instant with a 32-tap Kaiser-windowed sinc fractional-delay filter (beta 12, on the samples
// round(t)-15 to round(t)+16). These are the filters of the NumPy signal model. The delay filter
// is tabulated at 1/1024 of a sample and the table is interpolated linearly. Its error is below
// -100 dB up to 0.3 fs.
//
//   tic_frontend fe = new(seed);
//   fe.set_mode(1'b1, map);  fe.randomize_mismatch(0.06, 0.02, 16.0, 0.2);
//   fe.add_tone(0, 1800.0, 0.1, 0.0);  fe.set_gauss(1, 400.0, 0.2);  fe.noise_rms = 1.0;
//   fe.next_frame(frame, slot);   (tic_traffic does this every cycle)
class tic_frontend;
  localparam int LowpassTaps = 193;
  localparam int FracTaps = 32;
  localparam int FracPhases = 1024;
  localparam int RingSize = 1024;  // filtered noise history per group, power of two
  localparam longint RingMask = longint'(RingSize) - 1;
  localparam real LowpassBeta = 8.6;
  localparam real FracBeta = 12.0;
  localparam real Pi = 3.141592653589793;

  // Sub-ADC mismatch, per physical lane
  real skew[LANES];  // Ts, positive is late
  real gain[LANES];  // 1.0 nominal
  real offset[LANES];  // LSB
  real step_error[LANES];  // relative error of the true trim step
  real step_nominal;  // Ts
  real noise_rms;  // LSB
  real drift_rate[LANES];  // Ts per slot
  longint drift_first;
  longint drift_last;
  int unsigned code[LANES];  // landed trim code
  int unsigned settle;  // S

  // Mode and lane map
  bit dual;
  lane_map_t lane_map;

  // Inputs per group
  input_src_e source[GROUPS];
  tone_t tones[GROUPS][$];
  real gauss_rms[GROUPS];
  real gauss_band[GROUPS];
  real white_rms[GROUPS];

  // Clipping bursts, scheduled and periodic
  burst_t bursts[$];
  input_change_t input_changes[$];
  longint burst_period;
  longint burst_length;
  real burst_gain;

  longint frame_count;
  longint last_slot;

  local tic_rng noise_rng;
  local tic_rng input_rng[GROUPS];
  local longint unsigned seed;
  local trim_landing_t landings[$];
  local mode_change_t mode_changes[$];
  local longint mode_frame0;  // frame at which the present mode started
  local real time0;  // input time at that frame, in Ts
  local real lowpass[LowpassTaps];
  local real frac_table[FracPhases+1][FracTaps];
  local real white_hist[GROUPS][LowpassTaps];
  local int white_pos[GROUPS];
  local real ring[GROUPS][RingSize];
  local longint ring_next[GROUPS];  // index of the next filtered sample to generate
  local bit ring_live[GROUPS];
  local real ring_band[GROUPS];  // band the lowpass was built for

  function new(longint unsigned test_seed = 1);
    seed = test_seed;
    noise_rng = new(seed, 100);
    for (int g = 0; g < GROUPS; g++) input_rng[g] = new(seed, 64'(101 + g));
    step_nominal = real'(STEP_RESET) / 1048576.0;
    noise_rms = 0.0;
    settle = int'(SETTLE_RESET);
    dual = 1'b0;
    for (int l = 0; l < LANES; l++) lane_map[l] = lane_idx_t'(l);
    for (int p = 0; p < LANES; p++) begin
      skew[p] = 0.0;
      gain[p] = 1.0;
      offset[p] = 0.0;
      step_error[p] = 0.0;
      code[p] = int'(TRIM_RESET);
      drift_rate[p] = 0.0;
    end
    drift_first = 0;
    drift_last  = -1;
    for (int g = 0; g < GROUPS; g++) begin
      source[g] = SRC_SILENCE;
      gauss_rms[g] = 0.0;
      gauss_band[g] = 0.2;
      white_rms[g] = 0.0;
      ring_live[g] = 1'b0;
      ring_band[g] = -1.0;
    end
    burst_period = 0;
    burst_length = 0;
    burst_gain = 1.0;
    frame_count = 0;
    last_slot = -1;
    mode_frame0 = 0;
    time0 = 0.0;
    build_frac_table();
  endfunction

  // CONFIGURATION

  function int unsigned channels();
    return dual ? LANES / 2 : LANES;
  endfunction

  function void set_mode(bit dual_mode, lane_map_t map);
    rebase();
    dual = dual_mode;
    lane_map = map;
  endfunction

  // The mode and map take effect from the frame of the given slot on
  function void schedule_mode(longint slot, bit dual_mode, lane_map_t map);
    mode_changes.push_back('{slot: slot, dual: dual_mode, lane_map: map});
  endfunction

  function void set_silence(int group);
    source[group] = SRC_SILENCE;
    tones[group].delete();
  endfunction

  function void add_tone(int group, real amp, real freq, real phase = 0.0);
    tone_t tone;
    tone.amp = amp;
    tone.freq = freq;
    tone.phase = phase;
    source[group] = SRC_TONES;
    tones[group].push_back(tone);
  endfunction

  function void set_gauss(int group, real rms, real band = 0.2);
    source[group] = SRC_GAUSS;
    gauss_rms[group] = rms;
    gauss_band[group] = band;
    tones[group].delete();
  endfunction

  function void set_white(int group, real rms);
    source[group] = SRC_WHITE;
    white_rms[group] = rms;
    tones[group].delete();
  endfunction

  // Scale the input of every group by gain on slots first_slot to first_slot + length - 1
  function void add_burst(longint first_slot, longint length, real scale);
    bursts.push_back('{slot: first_slot, length: length, gain: scale});
  endfunction

  // The input of a group changes on the frame of the change's slot
  function void schedule_input(input_change_t change);
    input_changes.push_back(change);
  endfunction

  // Ramp the skew of lane p by rate[p] Ts per slot on slots first_slot to last_slot
  function void set_drift(real rate[LANES], longint first_slot, longint last_slot);
    drift_rate  = rate;
    drift_first = first_slot;
    drift_last  = last_slot;
  endfunction

  // Uniform mismatch within the given bounds on every physical lane
  function void randomize_mismatch(real skew_max, real gain_max, real offset_max,
                                   real step_error_max);
    tic_rng rng = new(seed, 102);
    for (int p = 0; p < LANES; p++) begin
      skew[p] = rng.uniform_range(-skew_max, skew_max);
      gain[p] = 1.0 + rng.uniform_range(-gain_max, gain_max);
      offset[p] = rng.uniform_range(-offset_max, offset_max);
      step_error[p] = rng.uniform_range(-step_error_max, step_error_max);
    end
  endfunction

  // Converter noise rms that, with the quantization noise, gives snr_db on a full tone of the
  // given amplitude
  static function real noise_for_snr(real amp, real snr_db);
    real total;
    total = amp * amp / 2.0 * (10.0 ** (-snr_db / 10.0));
    return (total > 1.0 / 12.0) ? $sqrt(total - 1.0 / 12.0) : 0.0;
  endfunction

  function real step_true(int p);
    return step_nominal * (1.0 + step_error[p]);
  endfunction

  // Sampling error of lane p left after its landed trim, in Ts
  function real effective_skew(int p);
    return skew[p] - (real'(code[p]) - 64.0) * step_true(p);
  endfunction

  // Sampling error of logical lane l of the present mode, in Ts
  function real channel_skew(int l);
    return effective_skew(int'(lane_map[l]));
  endfunction

  // TRIM RESPONSE

  // Called with the pins of every edge, before next_frame() of the slot after it. A strobe is taken
  // only while rst_ni is sampled high, because before the first clock edge the block's outputs are
  // not yet reset.
  function void watch(longint edge_count, logic rst_ni, logic update,
                      trim_code_t [LANES-1:0] codes);
    if (rst_ni === 1'b1 && update === 1'b1) begin
      landings.push_back('{slot: edge_count + longint'(settle), code: codes});
    end
  endfunction

  // FRAME GENERATION

  function void next_frame(output adc_frame_t frame, input longint slot = -1);
    int unsigned k;
    int          logical_of[LANES];
    real         burst;

    if (slot < 0) slot = last_slot + 1;
    last_slot = slot;
    while (mode_changes.size() > 0 && mode_changes[0].slot <= slot) begin
      set_mode(mode_changes[0].dual, mode_changes[0].lane_map);
      void'(mode_changes.pop_front());
    end
    while (landings.size() > 0 && landings[0].slot <= slot) begin
      for (int p = 0; p < LANES; p++) code[p] = int'(landings[0].code[p]);
      void'(landings.pop_front());
    end
    for (int i = 0; i < input_changes.size();) begin
      if (input_changes[i].slot <= slot) begin
        take_input(input_changes[i]);
        input_changes.delete(i);
      end else i++;
    end
    burst = burst_scale(slot);
    if (slot >= drift_first && slot <= drift_last) begin
      for (int p = 0; p < LANES; p++) skew[p] = skew[p] + drift_rate[p];
    end

    k = channels();
    for (int p = 0; p < LANES; p++) logical_of[p] = -1;
    for (int l = 0; l < LANES; l++) logical_of[lane_map[l]] = l;

    for (int p = 0; p < LANES; p++) begin
      real value;
      real instant;
      int  group;
      int  channel;
      value = 0.0;
      if (logical_of[p] >= 0) begin
        group = logical_of[p] / int'(k);
        channel = logical_of[p] % int'(k);
        instant = time0 + real'(k) * real'(frame_count - mode_frame0) + real'(channel)
                  + effective_skew(p);
        value = gain[p] * burst * input_at(group, instant);
      end
      value = value + offset[p];
      if (noise_rms > 0.0) value = value + noise_rms * noise_rng.gauss();
      quantize(value, frame.sample[p], frame.ovr[p]);
    end
    frame_count++;
  endfunction

  static function void quantize(real value, output adc_t sample, output logic ovr);
    real rounded;
    rounded = $floor(value + 0.5);
    ovr = 1'b0;
    if (rounded > 2047.0) begin
      rounded = 2047.0;
      ovr = 1'b1;
    end else if (rounded < -2048.0) begin
      rounded = -2048.0;
      ovr = 1'b1;
    end
    sample = adc_t'($rtoi(rounded));
  endfunction

  // Input of a group at time t (Ts)
  function real input_at(int group, real t);
    real sum;
    case (source[group])
      SRC_TONES: begin
        sum = 0.0;
        foreach (tones[group][i]) begin
          real cycles;
          cycles = tones[group][i].freq * t;
          cycles = cycles - $floor(cycles);
          sum = sum + tones[group][i].amp * $cos(2.0 * Pi * cycles + tones[group][i].phase);
        end
        return sum;
      end
      SRC_GAUSS: return gauss_rms[group] * gauss_at(group, t);
      SRC_WHITE: return white_rms[group] * input_rng[group].gauss();
      default:   return 0.0;
    endcase
  endfunction

  // Unit-power band-limited noise of a group at time t (Ts)
  function real gauss_at(int group, real t);
    longint base;
    real    taps[FracTaps];
    real    sum;
    base = delay_taps(t, taps);
    if (!ring_live[group] || ring_band[group] != gauss_band[group] ||
        base - 15 < ring_next[group] - longint'(RingSize) + 1) begin
      start_ring(group, base);
    end
    while (ring_next[group] <= base + 16) push_filtered(group);

    sum = 0.0;
    for (int i = 0; i < FracTaps; i++) begin
      sum = sum + taps[i] * ring[group][int'((base-15+longint'(i))&RingMask)];
    end
    return sum;
  endfunction

  // Fractional-delay filter applied to an arbitrary sequence: samples[0] is at time 0, and t must
  // leave 16 samples on either side. Used to check the filter on known signals.
  function real interpolate(const ref real samples[$], real t);
    longint base;
    int     first;
    real    taps  [FracTaps];
    real    sum;
    base  = delay_taps(t, taps);
    first = int'(base) - 15;
    sum   = 0.0;
    for (int i = 0; i < FracTaps; i++) begin
      sum = sum + taps[i] * samples[first+i];
    end
    return sum;
  endfunction

  // Weights of samples round(t) - 15 to round(t) + 16 for the value at t. Returns round(t).
  function longint delay_taps(real t, output real taps[FracTaps]);
    longint base;
    real    position;
    int     phase;
    real    weight;
    base = longint'($floor(t + 0.5));
    position = (t - real'(base) + 0.5) * real'(FracPhases);
    phase = int'($floor(position));
    if (phase >= FracPhases) phase = FracPhases - 1;
    if (phase < 0) phase = 0;
    weight = position - real'(phase);
    for (int i = 0; i < FracTaps; i++) begin
      taps[i] = (1.0 - weight) * frac_table[phase][i] + weight * frac_table[phase+1][i];
    end
    return base;
  endfunction

  function real lowpass_tap(int i);
    return lowpass[i];
  endfunction

  // HELPERS

  // Keep input time continuous across a change of K
  local function void rebase();
    time0 = time0 + real'(channels()) * real'(frame_count - mode_frame0);
    mode_frame0 = frame_count;
  endfunction

  local function void take_input(input_change_t change);
    case (change.source)
      SRC_TONES: begin
        set_silence(change.group);
        add_tone(change.group, change.tone.amp, change.tone.freq, change.tone.phase);
      end
      SRC_WHITE: set_white(change.group, change.rms);
      default:   set_silence(change.group);
    endcase
  endfunction

  local function real burst_scale(longint slot);
    real scale;
    scale = 1.0;
    foreach (bursts[i]) begin
      if (slot >= bursts[i].slot && slot < bursts[i].slot + bursts[i].length) begin
        scale = bursts[i].gain;
      end
    end
    if (burst_period > 0 && (slot % burst_period) < burst_length) scale = burst_gain;
    return scale;
  endfunction

  // Restart the noise of a group so that samples from first - 15 on exist. The lowpass runs
  // through a full history first, so the start carries no transient.
  local function void start_ring(int group, longint first);
    if (ring_band[group] != gauss_band[group]) build_lowpass(gauss_band[group]);
    ring_band[group] = gauss_band[group];
    for (int i = 0; i < LowpassTaps; i++) white_hist[group][i] = input_rng[group].gauss();
    white_pos[group] = 0;
    ring_next[group] = first - 15;
    ring_live[group] = 1'b1;
  endfunction

  local function void push_filtered(int group);
    real sum;
    int  index;
    white_hist[group][white_pos[group]] = input_rng[group].gauss();
    sum = 0.0;
    index = white_pos[group];
    for (int i = 0; i < LowpassTaps; i++) begin
      sum   = sum + lowpass[i] * white_hist[group][index];
      index = (index == 0) ? LowpassTaps - 1 : index - 1;
    end
    white_pos[group] = (white_pos[group] == LowpassTaps - 1) ? 0 : white_pos[group] + 1;
    ring[group][int'(ring_next[group]&RingMask)] = sum;
    ring_next[group]++;
  endfunction

  static function real bessel_i0(real x);
    real term;
    real sum;
    term = 1.0;
    sum  = 1.0;
    for (int k = 1; k < 200; k++) begin
      term = term * (x / (2.0 * real'(k))) * (x / (2.0 * real'(k)));
      sum  = sum + term;
      if (term < sum * 1.0e-17) break;
    end
    return sum;
  endfunction

  static function real sinc(real x);
    if (x == 0.0) return 1.0;
    return $sin(Pi * x) / (Pi * x);
  endfunction

  static function real kaiser(real x, real half_width, real beta);
    real ratio;
    ratio = x / half_width;
    if (ratio * ratio >= 1.0) return bessel_i0(0.0) / bessel_i0(beta);
    return bessel_i0(beta * $sqrt(1.0 - ratio * ratio)) / bessel_i0(beta);
  endfunction

  local function void build_lowpass(real band);
    real power;
    int  middle;
    middle = LowpassTaps / 2;
    power  = 0.0;
    for (int i = 0; i < LowpassTaps; i++) begin
      real x;
      x = real'(i - middle);
      lowpass[i] = 2.0 * band * sinc(2.0 * band * x) * kaiser(x, real'(middle), LowpassBeta);
      power = power + lowpass[i] * lowpass[i];
    end
    for (int i = 0; i < LowpassTaps; i++) lowpass[i] = lowpass[i] / $sqrt(power);
  endfunction

  // Row phase holds the weights for t = round(t) + phase / FracPhases - 0.5, and tap i weights the
  // sample round(t) - 15 + i
  local function void build_frac_table();
    for (int phase = 0; phase <= FracPhases; phase++) begin
      for (int i = 0; i < FracTaps; i++) begin
        real x;
        x = real'(phase) / real'(FracPhases) - 0.5 - real'(i - 15);
        frac_table[phase][i] = sinc(x) * kaiser(x, 16.0, FracBeta);
      end
    end
  endfunction
endclass
