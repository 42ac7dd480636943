// Register map of the APB port.
package tic_csr_pkg;

  import tic_pkg::*;

  // IDENTIFICATION
  localparam logic [15:0] ID_MAGIC = 16'h5443;
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd0;

  // CONTROL AND STATUS
  localparam int unsigned CONTROL_INDEX_W = 5;

  typedef enum logic [CONTROL_INDEX_W-1:0] {
    WORD_ID           = 5'd0,
    WORD_CTRL         = 5'd1,
    WORD_STATUS       = 5'd2,
    WORD_MODE         = 5'd3,
    WORD_APPLY        = 5'd4,
    WORD_TRIM_CTRL    = 5'd5,
    WORD_TRIM_MOVE    = 5'd6,
    WORD_ERR          = 5'd7,
    WORD_IRQ_STATUS   = 5'd8,
    WORD_IRQ_ENABLE   = 5'd9,
    WORD_PATTERN      = 5'd10,
    WORD_PATTERN_ERR  = 5'd11,
    WORD_OVR_STATUS   = 5'd12,
    WORD_CAPTURE_CTRL = 5'd16
  } control_word_e;

  // ARRAYS
  // Every array takes a 128-byte block, so the block number is address bits 11 to 7.
  localparam int unsigned ARRAY_BLOCK_LSB = 7;
  localparam int unsigned ARRAY_BLOCK_W = 5;
  localparam int unsigned ARRAY_INDEX_W = 5;

  typedef enum logic [ARRAY_BLOCK_W-1:0] {
    BLOCK_PATTERN_COUNT   = 5'd2,   // 0x0100
    BLOCK_OVR_COUNT       = 5'd3,   // 0x0180
    BLOCK_LANE_MAP_SINGLE = 5'd4,   // 0x0200
    BLOCK_LANE_MAP_DUAL   = 5'd5,   // 0x0280
    BLOCK_OFFSET_STAGE    = 5'd8,   // 0x0400
    BLOCK_GAIN_STAGE      = 5'd9,   // 0x0480
    BLOCK_SKEW_STAGE      = 5'd10,  // 0x0500
    BLOCK_ESQ_STAGE       = 5'd11,  // 0x0580
    BLOCK_OFFSET          = 5'd12,  // 0x0600
    BLOCK_GAIN            = 5'd13,  // 0x0680
    BLOCK_SKEW            = 5'd14,  // 0x0700
    BLOCK_ESQ             = 5'd15,  // 0x0780
    BLOCK_TRIM_STAGE      = 5'd16,  // 0x0800
    BLOCK_TRIM_CODE       = 5'd17,  // 0x0880
    BLOCK_TRIM_STEP       = 5'd18   // 0x0900
  } array_block_e;

  // DECODED REGISTER
  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_MODE,
    SEL_APPLY,
    SEL_TRIM_CTRL,
    SEL_TRIM_MOVE,
    SEL_ERR,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_PATTERN,
    SEL_PATTERN_ERR,
    SEL_OVR_STATUS,
    SEL_PATTERN_COUNT,
    SEL_OVR_COUNT,
    SEL_LANE_MAP_SINGLE,
    SEL_LANE_MAP_DUAL,
    SEL_OFFSET_STAGE,
    SEL_GAIN_STAGE,
    SEL_SKEW_STAGE,
    SEL_ESQ_STAGE,
    SEL_OFFSET,
    SEL_GAIN,
    SEL_SKEW,
    SEL_ESQ,
    SEL_TRIM_STAGE,
    SEL_TRIM_CODE,
    SEL_TRIM_STEP,
    SEL_CAPTURE_CTRL,
    SEL_CAL,
    SEL_SNAP,
    SEL_CAPTURE
  } csr_sel_e;

  // REGISTER LAYOUTS
  typedef struct packed {
    logic [15:0] magic;
    logic [7:0]  lanes;
    logic [3:0]  major;
    logic [3:0]  minor;
  } id_reg_t;

  typedef struct packed {
    logic [20:0] reserved_high;
    logic [2:0]  free_banks;
    logic        reserved_low;
    bank_t       bank;
    logic        trim_busy;
    logic        freeze_ack;
    logic        apply_pending;
    logic        switch_pending;
    mode_e       mode;
  } status_reg_t;

  typedef struct packed {
    logic [29:0] reserved;
    logic        at_sync;
    mode_e       target;
  } mode_reg_t;

  localparam int unsigned APPLY_OFFSET = 0;
  localparam int unsigned APPLY_GAIN = 1;
  localparam int unsigned APPLY_SKEW = 2;
  localparam int unsigned APPLY_AT_SYNC = 8;

  typedef struct packed {
    logic auto_dropped;
    logic capture_refused;
    logic sync_held;
    logic move_refused;
    logic switch_refused;
    logic apply_refused;
  } err_reg_t;

  localparam int unsigned ERR_W = $bits(err_reg_t);

  // Capture control. DONE is read-only and ignored on write.
  typedef struct packed {
    logic [22:0] reserved_high;
    logic        done;
    logic [4:0]  reserved_low;
    logic        source;
    logic        at_sync;
    logic        arm;
  } capture_ctrl_reg_t;

  localparam int unsigned CAPTURE_ARM = 0;
  localparam int unsigned CAPTURE_AT_SYNC = 1;
  localparam int unsigned CAPTURE_SOURCE = 2;

  // WRITABLE BITS
  localparam logic [APB_DW-1:0] CTRL_MASK = 32'h0000_0003;
  localparam logic [APB_DW-1:0] MODE_MASK = 32'h0000_0003;
  localparam logic [APB_DW-1:0] APPLY_MASK = 32'h0000_0107;
  localparam logic [APB_DW-1:0] TRIM_CTRL_MASK = 32'h0000_0007;
  localparam logic [APB_DW-1:0] TRIM_MOVE_MASK = 32'h0000_0001;
  localparam logic [APB_DW-1:0] ERR_MASK = 32'h0000_003f;
  localparam logic [APB_DW-1:0] IRQ_MASK = 32'h0000_00ff;
  localparam logic [APB_DW-1:0] PATTERN_MASK = 32'h0000_0003;
  localparam logic [APB_DW-1:0] LANE_MASK = APB_DW'((64'd1 << LANES) - 64'd1);
  localparam logic [APB_DW-1:0] LANE_MAP_MASK = LANES - 1;
  localparam logic [APB_DW-1:0] TRIM_CODE_MASK = 32'h0000_007f;
  localparam logic [APB_DW-1:0] STEP_MASK = 32'h0000_ffff;
  localparam logic [APB_DW-1:0] CAPTURE_CTRL_MASK = 32'h0000_0107;

  // FIELD LIMITS
  localparam logic [STEP_W-1:0] STEP_MIN = 16'd1888;  // 0.0018 Ts

  // CAPTURE BUFFER WINDOW
  // CAPTURE[f][w] sits at 0x4000 + 128 f + 4 w, so frames 0 to 127 have address bits 15 and 14 at
  // 01 and frames 128 to 255 at 10.
  localparam int unsigned CAPTURE_WORD_LSB = 2;
  localparam int unsigned CAPTURE_FRAME_LSB = 7;
  localparam int unsigned CAPTURE_DATA_WORDS = LANES / 2;
  localparam int unsigned CAPTURE_TUSER_WORDS = (TUSER_W + APB_DW - 1) / APB_DW;

  // CALIBRATION PLANE SPACE
  // Calibration registers sit in 256-byte pages at 0x1000, snapshot words in 0x2000 to 0x2BFF.
  localparam int unsigned CAL_PAGE_LSB = 8;
  localparam int unsigned CAL_PAGE_W = 4;
  localparam int unsigned CAL_WORD_W = 6;

  typedef enum logic [CAL_PAGE_W-1:0] {
    PAGE_CAL_WORDS = 4'd0,  // 0x1000
    PAGE_SNAPSHOT  = 4'd1,  // 0x1100
    PAGE_ACQ_EST   = 4'd2,  // 0x1200
    PAGE_TRACK     = 4'd3   // 0x1300
  } cal_page_e;

  typedef enum logic [CAL_WORD_W-1:0] {
    WORD_EST_CTRL       = 6'd0,
    WORD_EST_WINDOW     = 6'd1,
    WORD_EST_SIGMA2     = 6'd2,
    WORD_QUAL_BW_LO     = 6'd3,
    WORD_QUAL_BW_HI     = 6'd4,
    WORD_QUAL_LAG       = 6'd5,
    WORD_QUAL_POWER     = 6'd6,
    WORD_QUAL_CLIP      = 6'd7,
    WORD_QUAL_VAR       = 6'd8,
    WORD_QUAL_SPREAD    = 6'd9,
    WORD_QUAL_STATUS    = 6'd10,
    WORD_QUAL_COUNT     = 6'd11,
    WORD_TRACK_GAIN     = 6'd12,
    WORD_OG_GAIN        = 6'd13,
    WORD_ACQ_PASSES     = 6'd14,
    WORD_ACQ_SETTLED    = 6'd15,
    WORD_TRIM_THRESHOLD = 6'd16,
    WORD_LEARN_PERIOD   = 6'd17,
    WORD_LEARN_SHIFT    = 6'd18,
    WORD_EST_STATUS     = 6'd19,
    WORD_OG_COUNT       = 6'd20
  } cal_word_e;

  // Track coefficient words of page 0x1300, selected by address bits 7 to 4
  localparam logic [3:0] TRACK_WEIGHT_SINGLE_ROW = 4'h0;  // and 4'h1
  localparam logic [3:0] TRACK_WEIGHT_DUAL_ROW = 4'h2;  // and 4'h3
  localparam logic [3:0] TRACK_FILTER_SINGLE_ROW = 4'h4;
  localparam logic [3:0] TRACK_FILTER_DUAL_ROW = 4'h5;

  typedef enum logic [4:0] {
    CAL_NONE,
    CAL_EST_CTRL,
    CAL_EST_WINDOW,
    CAL_EST_SIGMA2,
    CAL_QUAL_BW_LO,
    CAL_QUAL_BW_HI,
    CAL_QUAL_LAG,
    CAL_QUAL_POWER,
    CAL_QUAL_CLIP,
    CAL_QUAL_VAR,
    CAL_QUAL_SPREAD,
    CAL_QUAL_STATUS,
    CAL_QUAL_COUNT,
    CAL_TRACK_GAIN,
    CAL_OG_GAIN,
    CAL_ACQ_PASSES,
    CAL_ACQ_SETTLED,
    CAL_TRIM_THRESHOLD,
    CAL_LEARN_PERIOD,
    CAL_LEARN_SHIFT,
    CAL_EST_STATUS,
    CAL_OG_COUNT,
    CAL_ACQ_EST,
    CAL_WEIGHT,
    CAL_FILTER
  } cal_sel_e;

  // Calibration register layouts
  typedef struct packed {
    logic [6:0] reserved_enable;
    logic       enable;
    logic [2:0] reserved_ref;
    logic [4:0] est_ref;
    logic [2:0] reserved_block;
    logic [4:0] block_log2;
    logic [1:0] reserved_beta;
    logic [4:0] beta_k;
    logic       recursive;
  } est_ctrl_reg_t;

  typedef struct packed {
    logic [18:0] reserved_floor;
    logic [4:0]  track_floor;
    logic [2:0]  reserved_init;
    logic [4:0]  track_init;
  } track_gain_reg_t;

  typedef struct packed {
    logic [11:0] reserved_ramp;
    logic [3:0]  og_ramp;
    logic [3:0]  reserved_gain;
    logic [3:0]  gain_shift;
    logic [3:0]  reserved_offset;
    logic [3:0]  offset_shift;
  } og_gain_reg_t;

  typedef struct packed {
    logic [15:0] clamps;
    logic [1:0]  reserved;
    logic [1:0]  committed_valid;
    logic [3:0]  passes_group1;
    logic [3:0]  passes_group0;
    cal_state_e  state_group1;
    cal_state_e  state_group0;
  } est_status_reg_t;

  localparam logic [APB_DW-1:0] EST_CTRL_MASK = 32'h011f_1f3f;
  localparam logic [APB_DW-1:0] WINDOW_MASK = 32'h0000_001f;
  localparam logic [APB_DW-1:0] HALF_MASK = 32'h0000_ffff;
  localparam logic [APB_DW-1:0] TRACK_GAIN_MASK = 32'h0000_1f1f;
  localparam logic [APB_DW-1:0] OG_GAIN_MASK = 32'h000f_0f0f;
  localparam logic [APB_DW-1:0] NIBBLE_MASK = 32'h0000_000f;
  localparam logic [APB_DW-1:0] BYTE_MASK = 32'h0000_00ff;
  localparam logic [15:0] TRIM_THRESHOLD_MIN = 16'd1048;  // 0.001 Ts
  localparam logic [15:0] TRIM_THRESHOLD_MAX = 16'd31457;  // 0.03 Ts

  // Calibration register reset values
  localparam track_coef_t TRACK_COEF_ONE = 16'sd4096;
  localparam cal_cfg_t CAL_CFG_RESET = '{
      enable: 1'b0,
      recursive: 1'b0,
      beta_k: 5'd12,
      block_log2: 5'd13,
      est_ref: '0,
      window_log2: 5'd8,
      sigma2: 32'd0,
      bw_lo: 16'd131,
      bw_hi: 16'd32768,
      lag: 16'd6144,
      power: 32'd1024,
      clip: 16'd16,
      var_min: 16'd32768,
      spread: 16'd16384,
      track_init: 5'd1,
      track_floor: 5'd12,
      offset_shift: 4'd1,
      gain_shift: 4'd1,
      og_ramp: 4'd9,
      acq_passes: 4'd3,
      acq_settled: 8'd16,
      trim_threshold: 16'd3146,
      learn_period: 8'd16,
      learn_shift: 4'd2,
      weight: {MODES{{(WEIGHTS - 1) * TRACK_COEF_W{1'b0}}, TRACK_COEF_ONE}},
      filter: {MODES{{(FILTER_TAPS - 1) * TRACK_COEF_W{1'b0}}, TRACK_COEF_ONE}}
  };

  // SNAPSHOT
  // SNAP[q][l][w] sits at 0x2000 + 0x200 q + 16 l + 4 w.
  localparam logic [3:0] SNAP_SPACE = 4'h2;
  localparam int unsigned SNAP_WORD_LSB = 2;
  localparam int unsigned SNAP_LANE_LSB = 4;
  localparam int unsigned SNAP_VALUE_LSB = 9;
  localparam int unsigned SNAP_CHUNK_W = 16;
  localparam int unsigned SNAP_WORDS = ACC_W / SNAP_CHUNK_W;

  typedef enum logic [2:0] {
    SNAP_C1    = 3'd0,
    SNAP_C2    = 3'd1,
    SNAP_C3    = 3'd2,
    SNAP_POWER = 3'd3,
    SNAP_MEAN  = 3'd4,
    SNAP_VAR   = 3'd5
  } snap_value_e;

  // One lane of the snapshot
  typedef struct packed {
    acc_t [LAGS-1:0]  msd;
    acc_t             power;
    acc_signed_t      mean;
    logic [VAR_W-1:0] variance;
  } snap_lane_t;

endpackage
