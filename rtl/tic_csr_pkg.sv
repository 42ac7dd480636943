// Register map of the APB port.
package tic_csr_pkg;

  import tic_pkg::*;

  // IDENTIFICATION
  localparam logic [15:0] ID_MAGIC = 16'h5443;
  localparam logic [7:0] ID_VERSION = 8'd1;

  // CONTROL AND STATUS
  localparam int unsigned CONTROL_INDEX_W = 4;

  typedef enum logic [CONTROL_INDEX_W-1:0] {
    WORD_ID          = 4'd0,
    WORD_CTRL        = 4'd1,
    WORD_STATUS      = 4'd2,
    WORD_MODE        = 4'd3,
    WORD_APPLY       = 4'd4,
    WORD_TRIM_CTRL   = 4'd5,
    WORD_TRIM_MOVE   = 4'd6,
    WORD_ERR         = 4'd7,
    WORD_IRQ_STATUS  = 4'd8,
    WORD_IRQ_ENABLE  = 4'd9,
    WORD_PATTERN     = 4'd10,
    WORD_PATTERN_ERR = 4'd11,
    WORD_OVR_STATUS  = 4'd12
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
  typedef enum logic [4:0] {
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
    SEL_TRIM_STEP
  } csr_sel_e;

  // REGISTER LAYOUTS
  typedef struct packed {
    logic [15:0] magic;
    logic [7:0]  lanes;
    logic [7:0]  version;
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
    logic sync_held;
    logic move_refused;
    logic switch_refused;
    logic apply_refused;
  } err_reg_t;

  localparam int unsigned ERR_W = $bits(err_reg_t);

  // WRITABLE BITS
  localparam logic [APB_DW-1:0] CTRL_MASK = 32'h0000_0003;
  localparam logic [APB_DW-1:0] MODE_MASK = 32'h0000_0003;
  localparam logic [APB_DW-1:0] APPLY_MASK = 32'h0000_0107;
  localparam logic [APB_DW-1:0] TRIM_CTRL_MASK = 32'h0000_0007;
  localparam logic [APB_DW-1:0] TRIM_MOVE_MASK = 32'h0000_0001;
  localparam logic [APB_DW-1:0] ERR_MASK = 32'h0000_000f;
  localparam logic [APB_DW-1:0] IRQ_MASK = 32'h0000_00ff;
  localparam logic [APB_DW-1:0] PATTERN_MASK = 32'h0000_0003;
  localparam logic [APB_DW-1:0] LANE_MASK = APB_DW'((64'd1 << LANES) - 64'd1);
  localparam logic [APB_DW-1:0] LANE_MAP_MASK = LANES - 1;
  localparam logic [APB_DW-1:0] TRIM_CODE_MASK = 32'h0000_007f;
  localparam logic [APB_DW-1:0] STEP_MASK = 32'h0000_ffff;

  // FIELD LIMITS
  localparam logic [STEP_W-1:0] STEP_MIN = 16'd1888;  // 0.0018 Ts

endpackage
