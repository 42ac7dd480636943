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
  localparam int unsigned EPOCH_W = 4;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  typedef enum logic [1:0] {
    COMMIT_NONE    = 2'd0,
    COMMIT_SYNC    = 2'd1,  // frame-sync apply or mode switch
    COMMIT_LANDING = 2'd2,  // trim landing or calibration-reset landing
    COMMIT_DEFER   = 2'd3   // immediate apply, immediate switch, loop results
  } commit_src_e;

  // Per-frame control decided by tic_ctx for the frame in the first ingest stage
  typedef struct packed {
    logic  unsettled;  // trim codes of this frame's mode not yet landed
    mode_e mode;
    bank_t bank;
  } frame_ctrl_t;

  // Metadata travelling with every frame slot, valid or not
  typedef struct packed {
    logic        valid;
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

  // Cycles from an accepted trim move to the first slot its event may start in
  localparam int unsigned TRIM_PREP = 4;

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
  } ctx_cmd_t;

  typedef struct packed {
    mode_e      mode;
    logic       apply_pending;
    logic       switch_pending;
    logic       sync_held;       // pulse
    logic       apply_refused;   // pulse
    logic       switch_refused;  // pulse
    logic       switch_done;     // pulse
    bank_t      bank;
    logic [2:0] free_banks;
    coef_set_t  stage_set;
    coef_set_t  work_set;        // running mode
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

  // HELPERS
  // e = d^2 / 2 rounded half up to 2^-26
  function automatic esq_t skew_square(input skew_t skew);
    logic signed [2*SKEW_W-1:0] square;
    square = skew * skew;
    return esq_t'((square + (1 << (ESQ_SHIFT - 1))) >>> ESQ_SHIFT);
  endfunction

endpackage
