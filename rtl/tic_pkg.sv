// Widths, formats, structs and enums shared by every Turbana-TIADC unit.
package tic_pkg;

  // BUILD SIZE
`ifdef TIC_SMALL
  localparam int unsigned LANES = 8;
`else
  localparam int unsigned LANES = 32;
`endif
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned GROUPS = 2;  // lane groups in dual-input mode
  localparam int unsigned HALF_LANES = LANES / 2;

  // MODES
  typedef enum logic {
    MODE_SINGLE = 1'b0,  // one input, K = LANES
    MODE_DUAL   = 1'b1   // two inputs, K = LANES / 2
  } mode_e;
  localparam int unsigned MODES = 2;

  // SAMPLE FORMATS
  localparam int unsigned ADC_W = 12;
  localparam int unsigned SAMPLE_W = 16;  // output TDATA lane
  localparam int unsigned IN_SHIFT = SAMPLE_W - ADC_W;
  localparam logic signed [ADC_W-1:0] ADC_MAX = 12'sh7ff;
  localparam logic signed [ADC_W-1:0] ADC_MIN = -12'sh800;

  typedef logic signed [ADC_W-1:0] adc_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic [LANE_W-1:0] lane_idx_t;

  // COEFFICIENT FORMATS
  // offset o: output LSB units; gain deviation g: 2^-18; skew d: 2^-20 Ts; e = d^2/2: 2^-26 Ts^2
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC = 18;
  localparam int unsigned SKEW_W = 16;
  localparam int unsigned SKEW_FRAC = 20;
  localparam int unsigned ESQ_W = 16;
  localparam int unsigned ESQ_FRAC = 26;
  localparam int unsigned ESQ_SHIFT = 2 * SKEW_FRAC + 1 - ESQ_FRAC;  // 15
  localparam logic signed [SKEW_W-1:0] SKEW_MAX = 16'sd31457;  // 0.03 Ts
  localparam logic signed [SKEW_W-1:0] SKEW_MIN = -16'sd31457;

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [GAIN_W-1:0] gain_t;
  typedef logic signed [SKEW_W-1:0] skew_t;
  typedef logic [ESQ_W-1:0] esq_t;

  typedef struct packed {
    offset_t offset;
    gain_t   gain;
    skew_t   skew;
    esq_t    esq;
  } coef_t;

  typedef coef_t [LANES-1:0] coef_set_t;

  // CORRECTION DATAPATH
  localparam int unsigned CORR_W = 18;  // u = x' - o and y = u + u * g
  localparam int unsigned GAIN_PROD_W = CORR_W + GAIN_W;
  localparam int unsigned FIR_REACH = 4;  // derivative taps reach +-4 samples
  localparam int unsigned FIR_COEF_FRAC = 14;
  localparam int unsigned D1_FRAC = 4;
  localparam int unsigned D2_FRAC = 0;
  localparam int unsigned D1_W = 24;
  localparam int unsigned D2_W = 21;
  localparam int unsigned TERM_FRAC = SKEW_FRAC + D1_FRAC + 2;  // 26, common LSB of both terms
  localparam int unsigned TERM_W = 44;

  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [D1_W-1:0] d1_t;
  typedef logic signed [D2_W-1:0] d2_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // PIPELINE
  localparam int unsigned INGEST_LAT = 4;
  localparam int unsigned OFFGAIN_LAT = 4;
  localparam int unsigned FDCORR_LAT = 6;
  localparam int unsigned OUT_LAT = 1;
  localparam int unsigned LATENCY = INGEST_LAT + OFFGAIN_LAT + FDCORR_LAT + OUT_LAT;  // 15

  // COMMIT RING
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANK_HOLD = 12;  // frames until a replaced bank is free
  localparam int unsigned SYNC_GAP = BANK_HOLD;  // minimum distance between applied syncs
  // The epoch advances at most once per cycle, and a write-back compares the epoch read at edge
  // E + CAL_DECIDE with the present one up to edge E + CAL_EVENT, which 2^EPOCH_W must exceed.
  localparam int unsigned EPOCH_W = 9;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  typedef enum logic [1:0] {
    COMMIT_NONE    = 2'd0,
    COMMIT_SYNC    = 2'd1,  // frame-sync apply or mode switch
    COMMIT_LANDING = 2'd2,  // trim landing or calibration-reset landing
    COMMIT_DEFER   = 2'd3   // immediate apply, immediate switch, loop results
  } commit_src_e;

  // GENERATION
  // The count advances at most once per slot. The longest compare of a stamped generation with the
  // present one, from a window's last slot E to its event request at edge E + CAL_EVENT, spans fewer
  // than 2^GEN_W slots, so it never meets a count that has wrapped. The tracker's late run spans two
  // windows and watches every change instead.
  localparam int unsigned GEN_W = 9;

  typedef logic [GEN_W-1:0] gen_t;

  // Per-frame control decided by tic_ctx for the frame in the first ingest stage
  typedef struct packed {
    logic  restart;    // switch slot or calibration reset slot, estimators start over
    gen_t  gen;        // generation the slot was taken with
    logic  unsettled;  // trim codes of this frame's mode not yet landed
    mode_e mode;
    bank_t bank;
  } frame_ctrl_t;

  // Metadata travelling with every frame slot, valid or not
  typedef struct packed {
    logic        valid;
    logic        sync;   // frame_sync_i of the slot
    frame_ctrl_t ctrl;
  } frame_meta_t;

  // UNIT INTERFACES
  typedef struct packed {
    frame_meta_t              meta;
    logic [LANES-1:0]         clip;
    adc_t [LANES-1:0] sample;        // logical lane order, zero in an invalid frame
  } ingest_frame_t;

  typedef struct packed {
    frame_meta_t       meta;
    logic [GROUPS-1:0] disc;
    logic [LANES-1:0]  clip;
    corr_t [LANES-1:0] prev;  // frame n-1 lanes, corrected with frame n's set
    corr_t [LANES-1:0] cur;
    corr_t [LANES-1:0] next;  // frame n+1 lanes, corrected with frame n's set
  } corr_frame_t;

  typedef struct packed {
    frame_meta_t         meta;
    logic [GROUPS-1:0]   disc;
    logic [LANES-1:0]    clip;
    sample_t [LANES-1:0] data;
  } out_frame_t;

  // STREAM
  localparam int unsigned TDATA_W = LANES * SAMPLE_W;
  localparam int unsigned TUSER_W = LANES + GROUPS;  // {disc, overrange}

  // TRIM
  localparam int unsigned TRIM_W = 7;
  localparam int unsigned STEP_W = 16;  // 2^-20 Ts
  localparam int unsigned SETTLE_W = 3;
  localparam logic [TRIM_W-1:0] TRIM_RESET = 7'd64;
  localparam logic [TRIM_W-1:0] TRIM_MAX = 7'd127;
  localparam logic [STEP_W-1:0] STEP_RESET = 16'd2097;  // 0.002 Ts
  localparam logic [STEP_W-1:0] STEP_LEARN_MIN = 16'd1510;  // 0.8 x the lowest step written
  localparam logic [SETTLE_W-1:0] SETTLE_MIN = 3'd1;
  localparam logic [SETTLE_W-1:0] SETTLE_MAX = 3'd5;
  localparam logic [SETTLE_W-1:0] SETTLE_RESET = 3'd4;

  typedef logic [TRIM_W-1:0] trim_code_t;
  typedef logic [STEP_W-1:0] trim_step_t;
  typedef logic signed [TRIM_W:0] trim_delta_t;

  // APB
  localparam int unsigned APB_AW = 16;
  localparam int unsigned APB_DW = 32;

  // Coefficient field selector for staging writes and read-back
  typedef enum logic [1:0] {
    FIELD_OFFSET = 2'd0,
    FIELD_GAIN   = 2'd1,
    FIELD_SKEW   = 2'd2,
    FIELD_ESQ    = 2'd3
  } coef_field_e;

  // Test-pattern checker
  typedef enum logic [1:0] {
    PATTERN_OFF  = 2'd0,
    PATTERN_RAMP = 2'd1,
    PATTERN_PRBS = 2'd2
  } pattern_e;

  // INTERRUPT SOURCES
  typedef enum int unsigned {
    IRQ_QUAL_LOSS0  = 0,
    IRQ_QUAL_LOSS1  = 1,
    IRQ_EST_RANGE   = 2,
    IRQ_TRIM_RAIL   = 3,
    IRQ_PATTERN     = 4,
    IRQ_CAPTURE     = 5,
    IRQ_SWITCH_DONE = 6,
    IRQ_ACQ_DONE    = 7
  } irq_e;
  localparam int unsigned IRQS = 8;

  // Cycles from an accepted trim event to the first slot it may strobe in. The held pairs of all lanes
  // go through one multiplier and one squarer.
  localparam int unsigned TRIM_PREP = LANES + 4;

  // REGISTER-SIDE INTERFACES
  localparam int unsigned COUNT_W = 16;

  typedef logic [COUNT_W-1:0] count_t;
  typedef lane_idx_t [LANES-1:0] lane_map_t;

  typedef struct packed {
    pattern_e              pattern;
    logic [LANES-1:0]      pattern_clear;  // pulse per physical lane
    logic [LANES-1:0]      ovr_clear;      // pulse per channel
    lane_map_t [MODES-1:0] lane_map;       // physical lane of each logical lane, per mode
  } ingest_cfg_t;

  typedef struct packed {
    logic [LANES-1:0]   pattern_err;
    logic [LANES-1:0]   ovr_sticky;
    count_t [LANES-1:0] pattern_count;
    count_t [LANES-1:0] ovr_count;
  } ingest_status_t;

  typedef struct packed {
    logic             stage_we;
    coef_field_e      stage_field;
    lane_idx_t        stage_lane;
    logic [15:0]      stage_data;
    logic             apply_req;       // pulse
    logic             apply_offset;
    logic             apply_gain;
    logic             apply_skew;
    logic             apply_at_sync;
    logic             switch_req;      // pulse
    mode_e            switch_mode;
    logic             switch_at_sync;
    logic [MODES-1:0] map_ok;
    logic             freeze;
    logic             cal_reset_req;   // pulse
    logic             ref_change;      // pulse, EST_REF written with a new value
  } ctx_cmd_t;

  typedef struct packed {
    mode_e                 mode;
    logic                  apply_pending;
    logic                  switch_pending;
    logic                  sync_held;       // pulse
    logic                  apply_refused;   // pulse
    logic                  switch_refused;  // pulse
    logic                  switch_done;     // pulse
    bank_t                 bank;
    logic [2:0]            free_banks;
    coef_set_t             stage_set;
    coef_set_t             work_set;        // running mode
    coef_set_t [MODES-1:0] work_sets;       // every mode, for the register read
  } ctx_status_t;

  typedef struct packed {
    logic                   freeze;
    logic [SETTLE_W-1:0]    settle;
    trim_code_t [LANES-1:0] stage_code;
    logic                   move_req;    // pulse
    logic                   step_we;
    lane_idx_t              step_lane;
    trim_step_t             step_data;
  } trim_cmd_t;

  typedef struct packed {
    trim_code_t [LANES-1:0] code;           // running mode, logical channel order
    trim_step_t [LANES-1:0] step;           // running mode
    logic                   event_pending;
    logic                   move_refused;   // pulse
    logic                   rail;           // pulse
  } trim_status_t;

  // Loop write-back into the running mode's working set
  typedef struct packed {
    logic        valid;
    lane_idx_t   lane;
    coef_field_e field;  // FIELD_ESQ is never written
    logic [15:0] data;
    epoch_t      epoch;  // epoch at which the value was read
  } loop_write_t;

  // tic_trim to tic_ctx, for the slot in the first ingest stage this cycle
  typedef struct packed {
    logic              land_now;     // landing commit on this slot
    logic [LANES-1:0]  land_mask;    // channels replaced by held pairs
    skew_t [LANES-1:0] land_skew;
    esq_t [LANES-1:0]  land_esq;
    logic              unsettled;
    logic              event_busy;   // accepted, strobed or waiting to land
    logic              switch_land;  // landing slot of the last mode-switch strobe
  } trim_link_t;

  // tic_ctx to tic_trim, for the slot in the first ingest stage this cycle
  typedef struct packed {
    logic              event_ok;       // at least two banks free
    logic              switch_take;    // this slot is the first of a new mode
    mode_e             switch_mode;
    logic              cal_take;       // calibration reset takes effect on this slot
    logic              apply_pending;
    logic              cal_pending;    // calibration reset requested and not yet taken
    mode_e             mode;           // running mode
    skew_t [LANES-1:0] work_skew;      // running mode's working set
  } ctx_link_t;

  // CALIBRATION PLANE
  localparam int unsigned LAGS = 3;
  localparam int unsigned ACC_W = 48;  // estimator accumulators, 16 fraction bits in recursive mode
  localparam int unsigned ACC_FRAC = 16;
  localparam int unsigned DIFF_SQ_W = 32;  // u = (z[t] - z[t-L])^2
  localparam int unsigned POWER_SQ_W = 31;  // q = z^2
  localparam int unsigned ELIG_COUNT_W = 18;  // eligible slots since a clear, saturating at 2^17
  localparam int unsigned WSUM_W = 56;  // ungated group sums of one window
  localparam int unsigned LANE_SUM_W = 32;  // S1(c), signed
  localparam int unsigned LANE_SQ_SUM_W = 47;  // S2(c)
  localparam int unsigned VAR_W = 31;  // V(c)
  localparam int unsigned QUAL_CHECKS = 7;
  localparam int unsigned EST_W = 26;  // acquisition estimate, 2^-20 Ts
  // d + s of an acquisition event, 2^-20 Ts. Saturating t at 2^23 leaves every held d' unchanged,
  // because 127 code steps of at most 65,535 plus the skew range stay below it.
  localparam int unsigned BASE_W = 24;
  localparam int unsigned TRACK_FRAC = 8;  // tracker fraction bits below d
  localparam int unsigned WEIGHTS = 6;
  localparam int unsigned FILTER_TAPS = 3;
  localparam int unsigned TRACK_COEF_W = 16;  // weights and filter, 12 fraction bits
  localparam int unsigned WINDOW_LOG2_MIN = 8;
  localparam int unsigned WINDOW_LOG2_MAX = 16;
  localparam int unsigned BETA_K_MIN = 4;
  localparam int unsigned BETA_K_MAX = 20;
  localparam int unsigned BLOCK_LOG2_MIN = 4;
  localparam int unsigned BLOCK_LOG2_MAX = 16;

  // Window schedule, in edges after the last slot E of a window
  localparam int unsigned EST_DELAY = 33;  // estimators take slot n at edge n + LATENCY + EST_DELAY
  localparam int unsigned CAL_SUMS = 22;  // ungated window sums ready
  localparam int unsigned CAL_DECIDE = 48;  // decision, commit or restore, read point
  localparam int unsigned CAL_WRITE = 160;  // first loop write-back
  localparam int unsigned CAL_EVENT = CAL_WRITE + 3 * LANES;  // loop commit and event request

  typedef logic [ACC_W-1:0] acc_t;
  typedef logic signed [ACC_W-1:0] acc_signed_t;
  typedef logic signed [TRACK_COEF_W-1:0] track_coef_t;
  typedef logic signed [EST_W-1:0] estimate_t;
  typedef logic signed [BASE_W-1:0] event_base_t;

  typedef enum logic [1:0] {
    CAL_SETTLE  = 2'd0,
    CAL_ACQUIRE = 2'd1,
    CAL_TRACK   = 2'd2
  } cal_state_e;

  // Calibration registers as written
  typedef struct packed {
    logic                                     enable;
    logic                                     recursive;
    logic [4:0]                               beta_k;
    logic [4:0]                               block_log2;
    lane_idx_t                                est_ref;
    logic [4:0]                               window_log2;
    logic [31:0]                              sigma2;
    logic [15:0]                              bw_lo;
    logic [15:0]                              bw_hi;
    logic [15:0]                              lag;
    logic [31:0]                              power;
    logic [15:0]                              clip;
    logic [15:0]                              var_min;
    logic [15:0]                              spread;
    logic [4:0]                               track_init;
    logic [4:0]                               track_floor;
    logic [3:0]                               offset_shift;
    logic [3:0]                               gain_shift;
    logic [3:0]                               og_ramp;
    logic [3:0]                               acq_passes;
    logic [7:0]                               acq_settled;
    logic [15:0]                              trim_threshold;
    logic [7:0]                               learn_period;
    logic [3:0]                               learn_shift;
    track_coef_t [MODES-1:0][WEIGHTS-1:0]     weight;
    track_coef_t [MODES-1:0][FILTER_TAPS-1:0] filter;
  } cal_cfg_t;

  // tic_msd window events. start is high in the cycle after edge S + 16, done in the cycle after
  // edge E + CAL_SUMS, restart in the cycle after edge R + 16 for a restart slot R, and cfg, mode and
  // gen describe the window that ended.
  typedef struct packed {
    logic     start;
    logic     done;
    logic     restart;  // pulse, a slot with the restart flag reached the tap
    mode_e    mode;
    gen_t     gen;
    cal_cfg_t cfg;
  } window_t;

  typedef struct packed {
    logic [WSUM_W-1:0] sum_c1;
    logic [WSUM_W-1:0] sum_c2;
    logic [WSUM_W-1:0] sum_p;
    count_t            clips;   // saturating
  } group_sums_t;

  // Ungated sums of the window that ended, stable from edge E + CAL_SUMS to the next window's
  typedef struct packed {
    group_sums_t [GROUPS-1:0]                group;
    logic signed [LANES-1:0][LANE_SUM_W-1:0] sum_z;
    logic [LANES-1:0][LANE_SQ_SUM_W-1:0]     sum_zz;
  } window_sums_t;

  // tic_qual decision, high in the cycle before edge E + CAL_DECIDE
  typedef struct packed {
    logic              decide;
    logic [GROUPS-1:0] pass;
  } qual_decision_t;

  typedef struct packed {
    logic [GROUPS-1:0][QUAL_CHECKS-1:0] reasons;    // failed checks of the last decision
    logic [GROUPS-1:0]                  qualified;  // last decision
    count_t [GROUPS-1:0]                count;      // qualified windows since the last restart
    logic [GROUPS-1:0]                  loss;       // pulse with the decision
    logic [LANES-1:0][VAR_W-1:0]        variance;   // V(c) of the last decided window
  } qual_status_t;

  // Per-slot terms from tic_msd to the mean and power estimators in tic_offgain
  typedef struct packed {
    logic                             update;    // a tap slot is applied this cycle
    logic [GROUPS-1:0]                eligible;
    logic                             restart;   // clear live and committed state first
    logic                             first;     // first slot of a window
    mode_e                            mode;
    logic [4:0]                       beta_k;    // of the running window
    sample_t [LANES-1:0]              z;
    logic [LANES-1:0][POWER_SQ_W-1:0] zz;
  } tap_terms_t;

  // Committed MSD state
  typedef struct packed {
    acc_t [LANES-1:0][LAGS-1:0]          msd;    // [lane][L - 1]
    logic [GROUPS-1:0][ELIG_COUNT_W-1:0] count;
    logic [GROUPS-1:0]                   valid;
  } msd_state_t;

  // Sequencer control of the MSD bank
  typedef struct packed {
    logic [GROUPS-1:0] clear;    // pulse, clear C and the count at the next window start
    logic [GROUPS-1:0] acquire;  // level, the group collects a pass, block mode unless RECURSIVE
    logic [GROUPS-1:0] track;    // level, window mode: C is cleared at every window start
  } msd_ctrl_t;

  // Committed mean and power
  typedef struct packed {
    acc_t [LANES-1:0]        power;
    acc_signed_t [LANES-1:0] mean;
  } og_state_t;

  // Gated window sums of the offset and gain loops
  localparam int unsigned WIN_COUNT_W = 17;  // N
  localparam int unsigned WIN_MEAN_W = 33;  // W1, signed
  localparam int unsigned WIN_POWER_W = 47;  // W2
  localparam int unsigned WIN_MEAN_LOW_W = 16;
  localparam int unsigned WIN_POWER_LOW_W = 24;
  localparam int unsigned OG_FRAC_W = 16;  // fraction bits kept below o and g
  localparam int unsigned OG_SHIFT_W = 5;  // so and gs, up to 15
  localparam int unsigned OG_SCALE_W = 10;  // r, 257 to 512
  localparam int unsigned OG_SCALE_LOG2 = 9;

  typedef logic [WIN_COUNT_W-1:0] win_count_t;
  typedef logic signed [OG_FRAC_W-1:0] og_frac_t;
  typedef logic [OG_SHIFT_W-1:0] og_shift_t;
  typedef logic [OG_SCALE_W-1:0] og_scale_t;

  typedef logic signed [WIN_MEAN_W-1:0] win_mean_sum_t;
  typedef logic [WIN_POWER_W-1:0] win_power_sum_t;

  // Running sums add the carry out of the low half to the high half one slot late, so they read as
  // {high + carry, low}.
  typedef struct packed {
    logic signed [WIN_MEAN_W-WIN_MEAN_LOW_W-1:0] high;
    logic                                        carry;
    logic [WIN_MEAN_LOW_W-1:0]                   low;
  } win_mean_t;

  typedef struct packed {
    logic [WIN_POWER_W-WIN_POWER_LOW_W-1:0] high;
    logic                                   carry;
    logic [WIN_POWER_LOW_W-1:0]             low;
  } win_power_t;

  // Sums of the last decided window, stable from edge E + CAL_DECIDE to the next decision
  typedef struct packed {
    win_count_t [GROUPS-1:0]    count;
    win_mean_sum_t [LANES-1:0]  mean;
    win_power_sum_t [LANES-1:0] power;
  } og_win_t;

  // Offset and gain loop run, high in the cycle after edge E + CAL_DECIDE
  typedef struct packed {
    logic                   run;
    logic [GROUPS-1:0]      groups;
    mode_e                  mode;
    og_shift_t [GROUPS-1:0] offset_shift;  // so
    og_shift_t [GROUPS-1:0] gain_shift;    // gs
    og_scale_t [GROUPS-1:0] offset_scale;  // ro
    og_scale_t [GROUPS-1:0] gain_scale;    // rg
    og_frac_t [LANES-1:0]   offset_frac;
    og_frac_t [LANES-1:0]   gain_frac;
  } og_run_t;

  // New offsets, gains and fractions, stable from edge E + CAL_WRITE - 8 to the next run
  typedef struct packed {
    logic [LANES-1:0]     valid;
    offset_t [LANES-1:0]  offset;
    gain_t [LANES-1:0]    gain;
    og_frac_t [LANES-1:0] offset_frac;
    og_frac_t [LANES-1:0] gain_frac;
    logic [GROUPS-1:0]    gain_kept;    // Pm was zero, the gains and fractions stay
  } og_result_t;

  // Sequencer to tic_trim. acquire and track are high in the cycle before edge E + CAL_EVENT, learn in
  // the cycle after edge E + CAL_DECIDE.
  typedef struct packed {
    logic                    acquire;        // acquisition event of the groups below
    logic                    track;          // tracking event check of the groups below
    logic [GROUPS-1:0]       groups;
    trim_code_t [LANES-1:0]  code;           // acquisition: new codes, logical order
    event_base_t [LANES-1:0] base;           // acquisition: d + s, the reference's d
    gen_t                    gen;            // generation of the window
    logic                    enable;
    lane_idx_t               est_ref;
    logic [15:0]             threshold;
    logic                    learn;          // tracker update of the groups in learn_groups
    logic [GROUPS-1:0]       learn_groups;
    logic [GROUPS-1:0]       learn_settled;  // the update's gain shift is TRACK_FLOOR
    logic [7:0]              learn_period;
    logic [3:0]              learn_shift;
  } auto_event_t;

  // tic_trim back to the sequencer
  typedef struct packed {
    logic              accepted;        // pulse, the request of this cycle was accepted
    logic              dropped;         // pulse, the request of this cycle was refused
    logic              landed;          // pulse, an automatic event landed on this slot
    logic              landed_acquire;
    logic [GROUPS-1:0] landed_groups;
    logic              rail;            // pulse, a code at its rail stopped a step
  } auto_status_t;

  // Sequencer status of the running mode
  typedef struct packed {
    cal_state_e [GROUPS-1:0] state;
    logic [GROUPS-1:0][3:0]  passes;
    count_t                  clamps;     // solver clamps, saturating
    estimate_t [LANES-1:0]   acq_est;
    logic                    est_range;  // pulse
    logic                    rail;       // pulse, an acquisition pass clamped a code
    logic                    acq_done;   // pulse
    count_t [GROUPS-1:0]     og_count;   // offset and gain loop runs
  } cal_status_t;

  // Shared divider: quotient = floor(num / den), saturated when it does not fit
  localparam int unsigned DIV_NUM_W = 58;
  localparam int unsigned DIV_DEN_W = 32;
  localparam int unsigned DIV_QUO_W = 26;
  localparam int unsigned DIV_TAG_W = 8;

  typedef struct packed {
    logic                 valid;
    logic [DIV_NUM_W-1:0] num;
    logic [DIV_DEN_W-1:0] den;
    logic [DIV_TAG_W-1:0] tag;
  } div_req_t;

  typedef struct packed {
    logic                 valid;
    logic [DIV_QUO_W-1:0] quotient;
    logic                 saturated;
    logic [DIV_TAG_W-1:0] tag;
  } div_resp_t;

  // Acquisition pass, start high in the cycle after edge E + CAL_DECIDE with the read-point values
  typedef struct packed {
    logic                   start;
    logic [GROUPS-1:0]      groups;
    mode_e                  mode;
    logic                   recursive;
    logic [4:0]             block_log2;
    logic [31:0]            sigma2;
    lane_idx_t              est_ref;
    skew_t [LANES-1:0]      skew;
    trim_code_t [LANES-1:0] code;
    trim_step_t [LANES-1:0] step;
  } solve_req_t;

  // Pass result, done high for one cycle no later than the cycle after edge E + CAL_EVENT - 8
  typedef struct packed {
    logic                    done;
    logic [GROUPS-1:0]       valid;     // B was not zero
    estimate_t [LANES-1:0]   estimate;
    trim_code_t [LANES-1:0]  code;      // new codes
    event_base_t [LANES-1:0] base;      // d + s, the reference's d
    logic [GROUPS-1:0]       range;     // a code or a held d' was clamped
    logic [GROUPS-1:0]       rail;      // a code was clamped
    logic [LANE_W:0]         clamps;    // negative v set to zero in this pass
  } solve_result_t;

  // Tracker update, start high in the cycle after edge E + CAL_DECIDE with the read-point values
  typedef struct packed {
    logic                             start;
    logic [GROUPS-1:0]                groups;
    mode_e                            mode;
    track_coef_t [WEIGHTS-1:0]        weight;
    track_coef_t [FILTER_TAPS-1:0]    filter;
    logic [GROUPS-1:0][4:0]           shift;   // s of each group
    skew_t [LANES-1:0]                skew;
    logic [LANES-1:0][TRACK_FRAC-1:0] frac;
  } track_req_t;

  // Tracker result, done high for one cycle no later than the cycle after edge E + CAL_WRITE + 2M - 8
  typedef struct packed {
    logic                             done;
    logic [GROUPS-1:0]                valid;  // an update was made
    skew_t [LANES-1:0]                skew;
    logic [LANES-1:0][TRACK_FRAC-1:0] frac;
  } track_result_t;

  // CAPTURE BUFFER
  localparam int unsigned CAPTURE_FRAMES = 256;
  localparam int unsigned CAPTURE_FRAME_W = 8;
  localparam int unsigned CAPTURE_WORD_W = 5;
  localparam int unsigned CAPTURE_TUSER_WORD = 16;

  typedef struct packed {
    logic arm;      // pulse, a write of CAPTURE_CTRL that was not refused
    logic at_sync;
    logic source;   // 0 corrected output, 1 lane-mapped input
  } capture_cmd_t;

  typedef struct packed {
    logic running;
    logic done;
    logic done_pulse;
  } capture_status_t;

  // Read request in the first access cycle, data in the second
  typedef struct packed {
    logic                       read;
    logic [CAPTURE_FRAME_W-1:0] frame;
    logic [CAPTURE_WORD_W-1:0]  word;
  } capture_read_t;

  // HELPERS
  // Group of a logical lane in a mode
  function automatic logic lane_group(input mode_e mode, input int unsigned lane);
    return mode == MODE_DUAL && lane >= HALF_LANES;
  endfunction

  // Logical lane of a channel within its group
  function automatic lane_idx_t group_lane(input logic dual, input logic group,
                                           input lane_idx_t channel);
    return dual && group ? channel | lane_idx_t'(HALF_LANES) : channel;
  endfunction

  // e = d^2 / 2 rounded half up to 2^-26
  function automatic esq_t skew_square(input skew_t skew);
    logic signed [2*SKEW_W-1:0] square;
    square = skew * skew;
    return esq_t'((square + (1 << (ESQ_SHIFT - 1))) >>> ESQ_SHIFT);
  endfunction

endpackage
