package tic_env_pkg;
  import tic_pkg::*;

  // PIN SAMPLE

  // Every DUT pin as sampled at one rising edge, 1step before it. edge_count numbers the edges from
  // time zero, so the first rising edge is 0.
  typedef struct packed {
    longint                 edge_count;
    logic                   rst_ni;
    logic                   rst_fell;     // rst_ni fell after the previous edge
    logic                   in_valid;
    adc_t [LANES-1:0]       in_sample;
    logic [LANES-1:0]       in_ovr;
    logic                   frame_sync;
    logic                   psel;
    logic                   penable;
    logic                   pwrite;
    logic [APB_AW-1:0]      paddr;
    logic [APB_DW-1:0]      pwdata;
    logic [APB_DW/8-1:0]    pstrb;
    logic                   pready;
    logic [APB_DW-1:0]      prdata;
    logic                   pslverr;
    logic                   tvalid;
    logic [TDATA_W-1:0]     tdata;
    logic [TUSER_W-1:0]     tuser;
    trim_code_t [LANES-1:0] trim_code;
    logic                   trim_update;
    logic                   irq;
  } pin_sample_t;

  // One converter frame per physical lane
  typedef struct packed {
    logic [LANES-1:0] ovr;
    adc_t [LANES-1:0] sample;
  } adc_frame_t;

  typedef enum int unsigned {
    SRC_SILENCE,  // zero input
    SRC_TONES,    // sum of tones
    SRC_GAUSS,    // Gaussian noise band-limited to a fraction of fs
    SRC_WHITE     // white Gaussian noise at every instant
  } input_src_e;

  typedef enum int unsigned {
    TRAFFIC_FRONTEND,
    TRAFFIC_RAMP,
    TRAFFIC_PRBS
  } traffic_src_e;

  typedef struct {
    real amp;    // LSB
    real freq;   // fraction of fs
    real phase;  // rad
  } tone_t;

  typedef struct packed {
    longint                 slot;
    trim_code_t [LANES-1:0] code;
  } trim_landing_t;

  typedef struct packed {
    longint    slot;
    logic      dual;
    lane_map_t lane_map;
  } mode_change_t;

  typedef struct {
    longint slot;
    longint length;
    real    gain;
  } burst_t;

  // Input of a group from a slot on: one tone, white noise of rms, or silence
  typedef struct {
    longint     slot;
    int         group;
    input_src_e source;
    tone_t      tone;
    real        rms;
  } input_change_t;

  // Directory for run outputs (+OUTDIR=<dir>, build/test by default)
  function automatic string run_dir();
    string dir;
    if (!$value$plusargs("OUTDIR=%s", dir)) dir = "build/test";
    return dir;
  endfunction

  // RANDOM NUMBERS

  // Small deterministic generator (xoshiro256**, seeded through splitmix64). Every component owns
  // one, seeded from the test seed and a stream number, so a run is reproduced from +SEED alone and
  // adding draws in one component never shifts another.
  //   tic_rng rng = new(seed, stream);
  //   bit b = rng.chance(0.1);  int k = rng.range(1, 8);  real g = rng.gauss();
  class tic_rng;
    local longint unsigned state      [4];
    local bit              have_spare;
    local real             spare;

    function new(longint unsigned seed = 1, longint unsigned stream = 0);
      reseed(seed, stream);
    endfunction

    function void reseed(longint unsigned seed, longint unsigned stream = 0);
      longint unsigned mix;
      mix = seed ^ (stream * 64'h9e37_79b9_7f4a_7c15);
      for (int i = 0; i < 4; i++) state[i] = splitmix(mix);
      have_spare = 1'b0;
    endfunction

    local function longint unsigned splitmix(ref longint unsigned x);
      longint unsigned z;
      x = x + 64'h9e37_79b9_7f4a_7c15;
      z = x;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    local function longint unsigned rotl(longint unsigned x, int k);
      return (x << k) | (x >> (64 - k));
    endfunction

    function longint unsigned next64();
      longint unsigned result;
      longint unsigned t;
      result = rotl(state[1] * 5, 7) * 9;
      t = state[1] << 17;
      state[2] ^= state[0];
      state[3] ^= state[1];
      state[1] ^= state[2];
      state[0] ^= state[3];
      state[2] ^= t;
      state[3] = rotl(state[3], 45);
      return result;
    endfunction

    function int unsigned next32();
      return int'(next64() >> 32);
    endfunction

    // Uniform in [0, 1)
    function real uniform();
      return real'(next64() >> 11) * 1.1102230246251565e-16;
    endfunction

    // Uniform integer in [lo, hi]
    function int range(int lo, int hi);
      longint unsigned span;
      if (hi <= lo) return lo;
      span = longint'(hi) - longint'(lo) + 1;
      return int'(longint'(lo) + longint'(next64() % span));
    endfunction

    function real uniform_range(real lo, real hi);
      return lo + (hi - lo) * uniform();
    endfunction

    function bit chance(real probability);
      return uniform() < probability;
    endfunction

    // Standard normal, Box-Muller with the second value kept for the next call
    function real gauss();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(1.0 - uniform()));
      angle = 6.283185307179586 * uniform();
      spare = radius * $sin(angle);
      have_spare = 1'b1;
      return radius * $cos(angle);
    endfunction
  endclass

  `include "tic_env_bus.svh"
  `include "tic_env_frontend.svh"
  `include "tic_env_stream.svh"

endpackage
