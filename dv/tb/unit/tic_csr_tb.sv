module tic_csr_tb;
  import tic_pkg::*;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam realtime WATCHDOG = 2ms;
  localparam int unsigned M = LANES;

  // ADDRESSES
  localparam logic [15:0] ADDR_ERR = 16'h001C;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] ADDR_CAPTURE_CTRL = 16'h0040;
  localparam logic [15:0] ADDR_EST_CTRL = 16'h1000;
  localparam logic [15:0] ADDR_EST_WINDOW = 16'h1004;
  localparam logic [15:0] ADDR_EST_SIGMA2 = 16'h1008;
  localparam logic [15:0] ADDR_QUAL_BW_LO = 16'h100C;
  localparam logic [15:0] ADDR_QUAL_BW_HI = 16'h1010;
  localparam logic [15:0] ADDR_QUAL_LAG = 16'h1014;
  localparam logic [15:0] ADDR_QUAL_POWER = 16'h1018;
  localparam logic [15:0] ADDR_QUAL_CLIP = 16'h101C;
  localparam logic [15:0] ADDR_QUAL_VAR = 16'h1020;
  localparam logic [15:0] ADDR_QUAL_SPREAD = 16'h1024;
  localparam logic [15:0] ADDR_QUAL_STATUS = 16'h1028;
  localparam logic [15:0] ADDR_QUAL_COUNT = 16'h102C;
  localparam logic [15:0] ADDR_TRACK_GAIN = 16'h1030;
  localparam logic [15:0] ADDR_OG_GAIN = 16'h1034;
  localparam logic [15:0] ADDR_ACQ_PASSES = 16'h1038;
  localparam logic [15:0] ADDR_ACQ_SETTLED = 16'h103C;
  localparam logic [15:0] ADDR_TRIM_THRESHOLD = 16'h1040;
  localparam logic [15:0] ADDR_LEARN_PERIOD = 16'h1044;
  localparam logic [15:0] ADDR_LEARN_SHIFT = 16'h1048;
  localparam logic [15:0] ADDR_EST_STATUS = 16'h104C;
  localparam logic [15:0] ADDR_OG_COUNT = 16'h1050;
  localparam logic [15:0] ADDR_SNAPSHOT = 16'h1100;
  localparam logic [15:0] BASE_ACQ_EST = 16'h1200;
  localparam logic [15:0] BASE_WEIGHT_SINGLE = 16'h1300;
  localparam logic [15:0] BASE_WEIGHT_DUAL = 16'h1320;
  localparam logic [15:0] BASE_FILTER_SINGLE = 16'h1340;
  localparam logic [15:0] BASE_FILTER_DUAL = 16'h1350;
  localparam logic [15:0] BASE_SNAP = 16'h2000;
  localparam logic [15:0] BASE_CAPTURE = 16'h4000;

  // Interrupt and error bits
  localparam int unsigned IRQ_BIT_QUAL_LOSS0 = 0;
  localparam int unsigned IRQ_BIT_QUAL_LOSS1 = 1;
  localparam int unsigned IRQ_BIT_EST_RANGE = 2;
  localparam int unsigned IRQ_BIT_TRIM_RAIL = 3;
  localparam int unsigned IRQ_BIT_CAPTURE_DONE = 5;
  localparam int unsigned IRQ_BIT_ACQ_DONE = 7;
  localparam int unsigned ERR_BIT_CAPTURE_REFUSED = 4;
  localparam int unsigned ERR_BIT_AUTO_DROPPED = 5;

  // Hardware event sources the testbench can pulse
  typedef enum int unsigned {
    SRC_QUAL_LOSS0,
    SRC_QUAL_LOSS1,
    SRC_EST_RANGE,
    SRC_TRIM_RAIL,
    SRC_ACQ_RAIL,
    SRC_CAPTURE_DONE,
    SRC_ACQ_DONE,
    SRC_AUTO_DROPPED,
    SOURCES
  } source_e;

  logic                   clk;
  logic                   rst_ni;
  ingest_cfg_t            ingest_cfg;
  ingest_status_t         ingest_status;
  ctx_cmd_t               ctx_cmd;
  ctx_status_t            ctx_status;
  trim_cmd_t              trim_cmd;
  trim_status_t           trim_status;
  cal_cfg_t               cal_cfg;
  qual_status_t           qual_status;
  cal_status_t            cal_status;
  msd_state_t             msd_state;
  og_state_t              og_state;
  auto_status_t           auto_status;
  capture_cmd_t           capture_cmd;
  capture_status_t        capture_status;
  capture_read_t          capture_read;
  logic            [31:0] capture_rdata;
  logic                   irq;

  longint unsigned        edge_count;
  int unsigned            errors;
  int unsigned            checks;

  // Expected read value of every read-write calibration register
  logic            [31:0] expected_reg   [logic [15:0]];

  `include "tic_unit_apb.svh"
  `include "tic_unit_check.svh"

tic_csr u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b000),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .ingest_cfg_o    (ingest_cfg),
      .ingest_status_i (ingest_status),
      .ctx_cmd_o       (ctx_cmd),
      .ctx_status_i    (ctx_status),
      .trim_cmd_o      (trim_cmd),
      .trim_status_i   (trim_status),
      .cal_cfg_o       (cal_cfg),
      .qual_status_i   (qual_status),
      .cal_status_i    (cal_status),
      .msd_state_i     (msd_state),
      .og_state_i      (og_state),
      .auto_dropped_i  (auto_status.dropped),
      .capture_cmd_o   (capture_cmd),
      .capture_status_i(capture_status),
      .capture_read_o  (capture_read),
      .capture_rdata_i (capture_rdata),
      .irq_o           (irq)
  );

  // HARDWARE EVENTS
  // Pulses requested here are driven for exactly one cycle, either in the next cycle or in the
  // completing cycle of the next write.
  logic [SOURCES-1:0] pulse_now;
  logic [SOURCES-1:0] pulse_on_write;
  logic [SOURCES-1:0] pulse;
  longint unsigned    pulse_edge;  // rising edge that samples the last pulse

  always @(negedge clk) begin
    pulse = '0;
    if (pulse_now != '0) begin
      pulse      = pulse_now;
      pulse_now  = '0;
      pulse_edge = edge_count + 1;
    end
    if (pulse_on_write != '0 && psel && penable && pready && pwrite) begin
      pulse          = pulse | pulse_on_write;
      pulse_on_write = '0;
      pulse_edge     = edge_count + 1;
    end
    qual_status.loss[0]       = pulse[SRC_QUAL_LOSS0];
    qual_status.loss[1]       = pulse[SRC_QUAL_LOSS1];
    cal_status.est_range      = pulse[SRC_EST_RANGE];
    trim_status.rail          = pulse[SRC_TRIM_RAIL];
    cal_status.rail           = pulse[SRC_ACQ_RAIL];
    capture_status.done_pulse = pulse[SRC_CAPTURE_DONE];
    cal_status.acq_done       = pulse[SRC_ACQ_DONE];
    auto_status.dropped       = pulse[SRC_AUTO_DROPPED];
  end

  // COMMITTED STATE
  // While enabled, every cycle between rising edges e and e + 1 carries the values of e.
  bit snap_drive;

  function automatic logic [47:0] state_value(longint unsigned cycle, int lane, int value);
    logic [63:0] mix;
    mix = (64'(cycle) * 64'h9E37_79B9_7F4A_7C15) ^ (64'(lane) << 40) ^ (64'(value) << 56);
    mix = mix ^ (mix >> 29);
    mix = mix * 64'hBF58_476D_1CE4_E5B9;
    return mix[63:16];
  endfunction

  always @(negedge clk) begin
    if (snap_drive) begin
      for (int lane = 0; lane < M; lane++) begin
        for (int lag = 0; lag < LAGS; lag++) begin
          msd_state.msd[lane][lag] = state_value(edge_count, lane, lag);
        end
        og_state.power[lane] = state_value(edge_count, lane, 3);
        og_state.mean[lane] = state_value(edge_count, lane, 4);
        qual_status.variance[lane] = VAR_W'(state_value(edge_count, lane, 5));
      end
      msd_state.valid = 2'(edge_count);
    end
  end

  // CAPTURE BUFFER STAND-IN
  // A read issued in one cycle returns data in the next, and the data names the frame and word.
  function automatic logic [31:0] capture_word(logic [7:0] frame, logic [4:0] word);
    return {8'hC5, frame, 11'h0, word} ^ {frame, frame, frame, frame};
  endfunction

  int unsigned capture_reads;
  logic [7:0] read_frame;
  logic [4:0] read_word;
  bit read_pending;

  // Requests are sampled shortly before the rising edge, after every falling-edge change.
  initial begin
    forever begin
      @(negedge clk);
      #(HALF_PERIOD - 0.1ns);
      read_pending = capture_read.read;
      if (capture_read.read) begin
        read_frame = capture_read.frame;
        read_word  = capture_read.word;
        capture_reads++;
        if (!(psel && penable && !pready && !pwrite)) begin
          $display("ERROR at edge %0d: capture read outside the first access cycle", edge_count);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    capture_rdata <= read_pending ? capture_word(read_frame, read_word) : 32'hDEAD_BEEF;
  end

  // ACTION PULSE MONITOR
  int unsigned     ref_change_count;
  longint unsigned ref_change_edge;
  int unsigned     arm_count;
  longint unsigned arm_edge;
  capture_cmd_t    arm_cmd;

  always @(negedge clk) begin
    if (rst_ni && ctx_cmd.ref_change) begin
      ref_change_count++;
      ref_change_edge = edge_count;
    end
    if (rst_ni && capture_cmd.arm) begin
      arm_count++;
      arm_edge = edge_count;
      arm_cmd  = capture_cmd;
    end
  end

  // EXPECTED CONFIGURATION
  function automatic logic [31:0] get_reg(logic [15:0] addr);
    return expected_reg[addr];
  endfunction

  task automatic check_cfg();
    logic [31:0] est_ctrl;
    logic [31:0] track_gain;
    logic [31:0] og_gain;
    est_ctrl   = get_reg(ADDR_EST_CTRL);
    track_gain = get_reg(ADDR_TRACK_GAIN);
    og_gain    = get_reg(ADDR_OG_GAIN);
    check(cal_cfg.recursive == est_ctrl[0], "cfg recursive");
    check(cal_cfg.beta_k == est_ctrl[5:1], "cfg beta_k");
    check(cal_cfg.block_log2 == est_ctrl[12:8], "cfg block_log2");
    check(32'(cal_cfg.est_ref) == 32'(est_ctrl[20:16]), "cfg est_ref");
    check(cal_cfg.enable == est_ctrl[24], "cfg enable");
    check(cal_cfg.window_log2 == get_reg(ADDR_EST_WINDOW) [4:0], "cfg window");
    check(cal_cfg.sigma2 == get_reg(ADDR_EST_SIGMA2), "cfg sigma2");
    check(cal_cfg.bw_lo == get_reg(ADDR_QUAL_BW_LO) [15:0], "cfg bw_lo");
    check(cal_cfg.bw_hi == get_reg(ADDR_QUAL_BW_HI) [15:0], "cfg bw_hi");
    check(cal_cfg.lag == get_reg(ADDR_QUAL_LAG) [15:0], "cfg lag");
    check(cal_cfg.power == get_reg(ADDR_QUAL_POWER), "cfg power");
    check(cal_cfg.clip == get_reg(ADDR_QUAL_CLIP) [15:0], "cfg clip");
    check(cal_cfg.var_min == get_reg(ADDR_QUAL_VAR) [15:0], "cfg var");
    check(cal_cfg.spread == get_reg(ADDR_QUAL_SPREAD) [15:0], "cfg spread");
    check(cal_cfg.track_init == track_gain[4:0], "cfg track_init");
    check(cal_cfg.track_floor == track_gain[12:8], "cfg track_floor");
    check(cal_cfg.offset_shift == og_gain[3:0], "cfg offset_shift");
    check(cal_cfg.gain_shift == og_gain[11:8], "cfg gain_shift");
    check(cal_cfg.og_ramp == og_gain[19:16], "cfg og_ramp");
    check(cal_cfg.acq_passes == get_reg(ADDR_ACQ_PASSES) [3:0], "cfg acq_passes");
    check(cal_cfg.acq_settled == get_reg(ADDR_ACQ_SETTLED) [7:0], "cfg acq_settled");
    check(cal_cfg.trim_threshold == get_reg(ADDR_TRIM_THRESHOLD) [15:0], "cfg trim_threshold");
    check(cal_cfg.learn_period == get_reg(ADDR_LEARN_PERIOD) [7:0], "cfg learn_period");
    check(cal_cfg.learn_shift == get_reg(ADDR_LEARN_SHIFT) [3:0], "cfg learn_shift");
    for (int i = 0; i < WEIGHTS; i++) begin
      check(cal_cfg.weight[0][i] == get_reg(BASE_WEIGHT_SINGLE + 16'(4 * i)) [15:0], $sformatf(
            "cfg weight single %0d", i));
      check(cal_cfg.weight[1][i] == get_reg(BASE_WEIGHT_DUAL + 16'(4 * i)) [15:0], $sformatf(
            "cfg weight dual %0d", i));
    end
    for (int i = 0; i < FILTER_TAPS; i++) begin
      check(cal_cfg.filter[0][i] == get_reg(BASE_FILTER_SINGLE + 16'(4 * i)) [15:0], $sformatf(
            "cfg filter single %0d", i));
      check(cal_cfg.filter[1][i] == get_reg(BASE_FILTER_DUAL + 16'(4 * i)) [15:0], $sformatf(
            "cfg filter dual %0d", i));
    end
  endtask

  // Read every read-write calibration register against its expected value
  task automatic check_registers();
    foreach (expected_reg[addr]) apb_expect(addr, expected_reg[addr]);
    check_cfg();
  endtask

  // A write that must be accepted (stored) or refused (nothing changes)
  task automatic try_write(logic [15:0] addr, logic [31:0] data, bit legal);
    apb_write(addr, data, !legal);
    if (legal) expected_reg[addr] = data;
    apb_expect(addr, expected_reg[addr]);
  endtask

  // RESET
  task automatic reset_dut();
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    @(negedge clk);
  endtask

  task automatic reset_values();
    expected_reg.delete();
    expected_reg[ADDR_EST_CTRL] = 32'h0000_0D18;  // BETA_K 12, BLOCK_LOG2 13
    expected_reg[ADDR_EST_WINDOW] = 8;
    expected_reg[ADDR_EST_SIGMA2] = 0;
    expected_reg[ADDR_QUAL_BW_LO] = 131;
    expected_reg[ADDR_QUAL_BW_HI] = 32768;
    expected_reg[ADDR_QUAL_LAG] = 6144;
    expected_reg[ADDR_QUAL_POWER] = 1024;
    expected_reg[ADDR_QUAL_CLIP] = 16;
    expected_reg[ADDR_QUAL_VAR] = 32768;
    expected_reg[ADDR_QUAL_SPREAD] = 16384;
    expected_reg[ADDR_TRACK_GAIN] = 32'h0000_0C01;
    expected_reg[ADDR_OG_GAIN] = 32'h0009_0101;
    expected_reg[ADDR_ACQ_PASSES] = 3;
    expected_reg[ADDR_ACQ_SETTLED] = 16;
    expected_reg[ADDR_TRIM_THRESHOLD] = 3146;
    expected_reg[ADDR_LEARN_PERIOD] = 16;
    expected_reg[ADDR_LEARN_SHIFT] = 2;
    for (int i = 0; i < WEIGHTS; i++) begin
      expected_reg[BASE_WEIGHT_SINGLE+16'(4*i)] = (i == 0) ? 4096 : 0;
      expected_reg[BASE_WEIGHT_DUAL+16'(4*i)]   = (i == 0) ? 4096 : 0;
    end
    for (int i = 0; i < FILTER_TAPS; i++) begin
      expected_reg[BASE_FILTER_SINGLE+16'(4*i)] = (i == 0) ? 4096 : 0;
      expected_reg[BASE_FILTER_DUAL+16'(4*i)]   = (i == 0) ? 4096 : 0;
    end
    check_registers();

    apb_expect(ADDR_CAPTURE_CTRL, 0);
    apb_expect(ADDR_ERR, 0);
    apb_expect(ADDR_IRQ_STATUS, 0);
    apb_expect(ADDR_QUAL_STATUS, 0);
    apb_expect(ADDR_QUAL_COUNT, 0);
    apb_expect(ADDR_EST_STATUS, 0);
    apb_expect(ADDR_OG_COUNT, 0);
    apb_expect(ADDR_SNAPSHOT, 0);
    for (int l = 0; l < M; l++) begin
      apb_expect(BASE_ACQ_EST + 16'(4 * l), 0);
      for (int q = 0; q < 6; q++) begin
        for (int w = 0; w < 3; w++) apb_expect(snap_addr(q, l, w), 0);
      end
    end
  endtask

  function automatic logic [15:0] snap_addr(int q, int l, int w);
    return BASE_SNAP + 16'(32'h200 * q + 16 * l + 4 * w);
  endfunction

  function automatic logic [15:0] capture_addr(int f, int w);
    return 16'(32'h4000 + 128 * f + 4 * w);
  endfunction

  // UNMAPPED AND READ-ONLY
  task automatic decode_errors();
    logic [31:0] data;
    logic [15:0] unmapped [$];
    logic [15:0] read_only[$];
    unmapped = '{
        16'h0044,
        16'h007C,
        16'h1054,
        16'h10FC,
        16'h1104,
        16'h11FC,
        16'h1318,
        16'h131C,
        16'h1338,
        16'h133C,
        16'h134C,
        16'h135C,
        16'h1360,
        16'h13FC,
        16'h1400,
        16'h1FFC,
        16'h2C00,
        16'h2E00,
        16'h200C,
        16'h21FC,
        16'h3000,
        16'h3FFC,
        16'hC000,
        16'hFFFC
    };
    unmapped.push_back(BASE_ACQ_EST + 16'(4 * M));
    unmapped.push_back(capture_addr(0, 18));
    unmapped.push_back(capture_addr(255, 31));
    if (M < 32) begin
      unmapped.push_back(snap_addr(0, M, 0));
      unmapped.push_back(snap_addr(5, 31, 2));
      unmapped.push_back(capture_addr(3, M / 2));
      unmapped.push_back(capture_addr(3, 15));
      unmapped.push_back(capture_addr(3, 17));
    end
    read_only = '{ADDR_QUAL_STATUS, ADDR_QUAL_COUNT, ADDR_EST_STATUS, ADDR_OG_COUNT, BASE_ACQ_EST};
    read_only.push_back(BASE_ACQ_EST + 16'(4 * (M - 1)));
    read_only.push_back(snap_addr(0, 0, 0));
    read_only.push_back(snap_addr(5, M - 1, 2));
    read_only.push_back(capture_addr(0, 0));
    read_only.push_back(capture_addr(255, 16));
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, 1'b1);
      apb_write(unmapped[i], 32'h0, 1'b1);
    end
    foreach (read_only[i]) apb_write(read_only[i], 32'h0, 1'b1);

    // partial strobes
    begin
      bit error;
      longint unsigned done_edge;
      apb_transfer(1'b1, ADDR_EST_SIGMA2, 32'h1234, 4'b0011, data, error, done_edge);
      check(error, "partial write of EST_SIGMA2 accepted");
      apb_transfer(1'b1, BASE_WEIGHT_DUAL, 32'h1234, 4'b1110, data, error, done_edge);
      check(error, "partial write of TRACK_WEIGHT_DUAL accepted");
    end
    check_registers();
  endtask

  // RANGE CHECKS
  task automatic range_checks();
    // EST_CTRL: RECURSIVE [0], BETA_K [5:1] 4 to 20, BLOCK_LOG2 [12:8] 4 to 16, EST_REF [20:16]
    // below M, ENABLE [24]
    try_write(ADDR_EST_CTRL, est_ctrl(1, 3, 13, 0, 0), 0);
    try_write(ADDR_EST_CTRL, est_ctrl(1, 21, 13, 0, 0), 0);
    try_write(ADDR_EST_CTRL, est_ctrl(0, 8, 3, 0, 0), 0);
    try_write(ADDR_EST_CTRL, est_ctrl(0, 8, 17, 0, 0), 0);
    try_write(ADDR_EST_CTRL, est_ctrl(0, 8, 31, 0, 0), 0);
    try_write(ADDR_EST_CTRL, est_ctrl(0, 8, 13, 0, 0) | 32'h40, 0);
    try_write(ADDR_EST_CTRL, est_ctrl(0, 8, 13, 0, 0) | 32'h2000, 0);
    try_write(ADDR_EST_CTRL, est_ctrl(0, 8, 13, 0, 0) | 32'h0020_0000, 0);
    try_write(ADDR_EST_CTRL, est_ctrl(0, 8, 13, 0, 0) | 32'h0200_0000, 0);
    if (M < 32) try_write(ADDR_EST_CTRL, est_ctrl(0, 8, 13, M, 0), 0);
    try_write(ADDR_EST_CTRL, est_ctrl(1, 4, 4, M - 1, 1), 1);
    try_write(ADDR_EST_CTRL, est_ctrl(0, 20, 16, 0, 0), 1);

    try_write(ADDR_EST_WINDOW, 7, 0);
    try_write(ADDR_EST_WINDOW, 17, 0);
    try_write(ADDR_EST_WINDOW, 32'h28, 0);
    try_write(ADDR_EST_WINDOW, 16, 1);
    try_write(ADDR_EST_WINDOW, 8, 1);

    try_write(ADDR_EST_SIGMA2, 32'hFFFF_FFFF, 1);
    try_write(ADDR_QUAL_POWER, 32'h8000_0001, 1);
    foreach (half_regs[i]) begin
      try_write(half_regs[i], 32'h0001_0000, 0);
      try_write(half_regs[i], 32'h8000_0000, 0);
      try_write(half_regs[i], 32'h0000_FFFF, 1);
      try_write(half_regs[i], 32'h0000_0000, 1);
    end

    // TRACK_GAIN: TRACK_INIT [4:0], TRACK_FLOOR [12:8], floor not below init
    try_write(ADDR_TRACK_GAIN, 32'h0000_0506, 0);
    try_write(ADDR_TRACK_GAIN, 32'h0000_001F, 0);
    try_write(ADDR_TRACK_GAIN, 32'h0000_1F20, 0);
    try_write(ADDR_TRACK_GAIN, 32'h0000_3F00, 0);
    try_write(ADDR_TRACK_GAIN, 32'h0001_0C04, 0);
    try_write(ADDR_TRACK_GAIN, 32'h0000_0505, 1);
    try_write(ADDR_TRACK_GAIN, 32'h0000_1F1F, 1);
    try_write(ADDR_TRACK_GAIN, 32'h0000_1F00, 1);

    try_write(ADDR_OG_GAIN, 32'h0000_0110, 0);
    try_write(ADDR_OG_GAIN, 32'h0000_1101, 0);
    try_write(ADDR_OG_GAIN, 32'h0010_0101, 0);
    try_write(ADDR_OG_GAIN, 32'h0000_0100, 0);
    try_write(ADDR_OG_GAIN, 32'h0000_0001, 0);
    try_write(ADDR_OG_GAIN, 32'h000F_0F0F, 1);
    try_write(ADDR_OG_GAIN, 32'h0000_0101, 1);

    try_write(ADDR_ACQ_PASSES, 0, 0);
    try_write(ADDR_ACQ_PASSES, 16, 0);
    try_write(ADDR_ACQ_PASSES, 15, 1);
    try_write(ADDR_ACQ_PASSES, 1, 1);

    try_write(ADDR_ACQ_SETTLED, 256, 0);
    try_write(ADDR_ACQ_SETTLED, 0, 1);
    try_write(ADDR_ACQ_SETTLED, 255, 1);

    try_write(ADDR_TRIM_THRESHOLD, 1047, 0);
    try_write(ADDR_TRIM_THRESHOLD, 31458, 0);
    try_write(ADDR_TRIM_THRESHOLD, 32'h0001_0000 + 3146, 0);
    try_write(ADDR_TRIM_THRESHOLD, 1048, 1);
    try_write(ADDR_TRIM_THRESHOLD, 31457, 1);

    try_write(ADDR_LEARN_PERIOD, 0, 0);
    try_write(ADDR_LEARN_PERIOD, 256, 0);
    try_write(ADDR_LEARN_PERIOD, 255, 1);
    try_write(ADDR_LEARN_PERIOD, 1, 1);

    try_write(ADDR_LEARN_SHIFT, 16, 0);
    try_write(ADDR_LEARN_SHIFT, 15, 1);

    // Signed coefficient words must be sign extensions of 16 bits
    for (int i = 0; i < WEIGHTS; i++) begin
      logic [15:0] addr;
      addr = ((i % 2) == 0 ? BASE_WEIGHT_SINGLE : BASE_WEIGHT_DUAL) + 16'(4 * i);
      try_write(addr, 32'h0000_8000, 0);
      try_write(addr, 32'hFFFF_7FFF, 0);
      try_write(addr, 32'h0001_0000, 0);
      try_write(addr, (i < 3) ? 32'hFFFF_8000 : 32'h0000_7FFF, 1);
    end
    for (int i = 0; i < FILTER_TAPS; i++) begin
      try_write(BASE_FILTER_SINGLE + 16'(4 * i), 32'h0000_8001, 0);
      try_write(BASE_FILTER_SINGLE + 16'(4 * i), 32'hFFFF_F000 - 32'(i), 1);
      try_write(BASE_FILTER_DUAL + 16'(4 * i), 32'hFFFE_0000, 0);
      try_write(BASE_FILTER_DUAL + 16'(4 * i), 32'(1000 * i + 1), 1);
    end

    // Bits outside SNAPSHOT and CAPTURE_CTRL fields
    apb_write(ADDR_SNAPSHOT, 32'h8, 1'b1);
    apb_write(ADDR_SNAPSHOT, 32'h8000_0000, 1'b1);
    apb_write(ADDR_CAPTURE_CTRL, 32'h8, 1'b1);
    apb_write(ADDR_CAPTURE_CTRL, 32'h200, 1'b1);
    check(arm_count == 0, "a refused CAPTURE_CTRL write armed the capture");
    check_registers();
  endtask

  logic [15:0] half_regs[$] = '{
      ADDR_QUAL_BW_LO,
      ADDR_QUAL_BW_HI,
      ADDR_QUAL_LAG,
      ADDR_QUAL_CLIP,
      ADDR_QUAL_VAR,
      ADDR_QUAL_SPREAD
  };

  function automatic logic [31:0] est_ctrl(int recursive, int beta, int block, int reference,
                                           int enable);
    return 32'(recursive) | (32'(beta) << 1) | (32'(block) << 8) | (32'(reference) << 16)
        | (32'(enable) << 24);
  endfunction

  // Random legal values in every register, then the configuration port against the spec layout
  task automatic random_config(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int track_init = $urandom_range(0, 31);
      try_write(ADDR_EST_CTRL, est_ctrl(
                $urandom_range(
                    0, 1
                ),
                $urandom_range(
                    4, 20
                ),
                $urandom_range(
                    4, 16
                ),
                $urandom_range(
                    0, M - 1
                ),
                $urandom_range(
                    0, 1)
                ), 1);
      try_write(ADDR_EST_WINDOW, $urandom_range(8, 16), 1);
      try_write(ADDR_EST_SIGMA2, $urandom, 1);
      try_write(ADDR_QUAL_POWER, $urandom, 1);
      foreach (half_regs[i]) try_write(half_regs[i], $urandom_range(0, 65535), 1);
      try_write(ADDR_TRACK_GAIN, 32'(track_init) | (32'($urandom_range(track_init, 31)) << 8), 1);
      try_write(ADDR_OG_GAIN, 32'($urandom_range(1, 15)) | (32'($urandom_range(1, 15
                )) << 8) | (32'($urandom_range(0, 15)) << 16), 1);
      try_write(ADDR_ACQ_PASSES, $urandom_range(1, 15), 1);
      try_write(ADDR_ACQ_SETTLED, $urandom_range(0, 255), 1);
      try_write(ADDR_TRIM_THRESHOLD, $urandom_range(1048, 31457), 1);
      try_write(ADDR_LEARN_PERIOD, $urandom_range(1, 255), 1);
      try_write(ADDR_LEARN_SHIFT, $urandom_range(0, 15), 1);
      for (int i = 0; i < WEIGHTS; i++) begin
        try_write(BASE_WEIGHT_SINGLE + 16'(4 * i), 32'(signed'(16'($urandom))), 1);
        try_write(BASE_WEIGHT_DUAL + 16'(4 * i), 32'(signed'(16'($urandom))), 1);
      end
      for (int i = 0; i < FILTER_TAPS; i++) begin
        try_write(BASE_FILTER_SINGLE + 16'(4 * i), 32'(signed'(16'($urandom))), 1);
        try_write(BASE_FILTER_DUAL + 16'(4 * i), 32'(signed'(16'($urandom))), 1);
      end
      check_registers();
    end
  endtask

  // REFERENCE CHANGE
  task automatic reference_change();
    logic [31:0] base;
    logic [31:0] data;
    bit error;
    longint unsigned done_edge;
    int unsigned count_before;
    base = get_reg(ADDR_EST_CTRL) & ~32'h001F_0000;

    // Same reference, other fields changed: no pulse
    count_before = ref_change_count;
    try_write(ADDR_EST_CTRL, base ^ 32'h0100_0001 | (get_reg(ADDR_EST_CTRL) & 32'h001F_0000), 1);
    repeat (2) @(negedge clk);
    check(ref_change_count == count_before, "ref_change without a new EST_REF");

    // New reference: one pulse in the cycle after the completing edge
    for (int step = 0; step < 4; step++) begin
      int reference = (32'(cal_cfg.est_ref) + 1 + $urandom_range(0, M - 2)) % M;
      count_before = ref_change_count;
      apb_transfer(1'b1, ADDR_EST_CTRL, base | (32'(reference) << 16), 4'hf, data, error,
                   done_edge);
      expected_reg[ADDR_EST_CTRL] = base | (32'(reference) << 16);
      repeat (2) @(negedge clk);
      check(!error, "EST_CTRL write refused");
      check(ref_change_count == count_before + 1, "ref_change pulse count");
      check(ref_change_edge == done_edge, "ref_change pulse edge");
      check(32'(cal_cfg.est_ref) == reference, "EST_REF on the configuration port");
    end

    // A refused write never pulses
    count_before = ref_change_count;
    apb_write(ADDR_EST_CTRL, base | 32'h0000_0040 | (32'((32'(cal_cfg.est_ref) + 1) % M) << 16),
              1'b1);
    repeat (2) @(negedge clk);
    check(ref_change_count == count_before, "ref_change on a refused write");
  endtask

  // STATUS REGISTERS
  task automatic status_registers();
    for (int round = 0; round < 8; round++) begin
      logic [31:0] expected;
      @(negedge clk);
      for (int g = 0; g < GROUPS; g++) begin
        qual_status.reasons[g] = 7'($urandom);
        qual_status.qualified[g] = 1'($urandom);
        qual_status.count[g] = 16'($urandom);
        cal_status.state[g] = cal_state_e'($urandom_range(0, 2));
        cal_status.passes[g] = 4'($urandom);
        cal_status.og_count[g] = 16'($urandom);
      end
      cal_status.clamps = 16'($urandom);
      msd_state.valid   = 2'($urandom);
      for (int l = 0; l < M; l++) cal_status.acq_est[l] = estimate_t'($urandom);

      expected = {
        16'h0,
        qual_status.qualified[1],
        qual_status.reasons[1],
        qual_status.qualified[0],
        qual_status.reasons[0]
      };
      apb_expect(ADDR_QUAL_STATUS, expected);
      apb_expect(ADDR_QUAL_COUNT, {qual_status.count[1], qual_status.count[0]});
      expected = {
        cal_status.clamps,
        2'b00,
        msd_state.valid,
        cal_status.passes[1],
        cal_status.passes[0],
        2'(cal_status.state[1]),
        2'(cal_status.state[0])
      };
      apb_expect(ADDR_EST_STATUS, expected);
      apb_expect(ADDR_OG_COUNT, {cal_status.og_count[1], cal_status.og_count[0]});
      for (int l = 0; l < M; l++) begin
        apb_expect(BASE_ACQ_EST + 16'(4 * l), 32'(signed'(cal_status.acq_est[l])));
      end
    end
    @(negedge clk);
    qual_status.reasons = '0;
    qual_status.qualified = '0;
    qual_status.count = '0;
    cal_status.state = '{default: CAL_SETTLE};
    cal_status.passes = '0;
    cal_status.clamps = '0;
    cal_status.og_count = '0;
    cal_status.acq_est = '0;
    msd_state.valid = '0;
  endtask

  // SNAPSHOT
  function automatic logic [31:0] snap_expected(longint unsigned cycle, int q, int l, int w);
    logic [47:0] value;
    logic [15:0] chunk;
    value = state_value(cycle, l, q);
    if (q == 5) value = 48'(value[VAR_W-1:0]);
    chunk = value[16*w+:16];
    if (q == 4 && w == 2) return 32'(signed'(chunk));
    return 32'(chunk);
  endfunction

  task automatic snapshot_coherence();
    logic [31:0] data;
    bit error;
    longint unsigned done_edge;
    longint unsigned cycle;
    snap_drive = 1'b1;
    repeat (3) @(negedge clk);
    for (int take = 0; take < 3; take++) begin
      apb_transfer(1'b1, ADDR_SNAPSHOT, 32'h1, 4'hf, data, error, done_edge);
      check(!error, "SNAPSHOT write refused");
      // The copy at edge k takes the state of the cycle before edge k.
      cycle = done_edge - 1;

      // Writes of 0 and of the read-only bits take no snapshot.
      apb_write(ADDR_SNAPSHOT, 32'h0);
      apb_write(ADDR_SNAPSHOT, 32'h6);

      apb_expect(ADDR_SNAPSHOT, 32'(2'(cycle)) << 1);
      for (int q = 0; q < 6; q++) begin
        for (int l = 0; l < M; l++) begin
          for (int w = 0; w < 3; w++) begin
            apb_expect(snap_addr(q, l, w), snap_expected(cycle, q, l, w));
          end
        end
      end
    end
    snap_drive = 1'b0;
    @(negedge clk);
    msd_state.valid = '0;
  endtask

  // INTERRUPTS AND ERRORS
  function automatic int unsigned irq_bit(source_e source);
    case (source)
      SRC_QUAL_LOSS0:   return IRQ_BIT_QUAL_LOSS0;
      SRC_QUAL_LOSS1:   return IRQ_BIT_QUAL_LOSS1;
      SRC_EST_RANGE:    return IRQ_BIT_EST_RANGE;
      SRC_TRIM_RAIL:    return IRQ_BIT_TRIM_RAIL;
      SRC_ACQ_RAIL:     return IRQ_BIT_TRIM_RAIL;
      SRC_CAPTURE_DONE: return IRQ_BIT_CAPTURE_DONE;
      default:          return IRQ_BIT_ACQ_DONE;
    endcase
  endfunction

  task automatic wait_pulse_done();
    repeat (2) @(negedge clk);
  endtask

  task automatic interrupts();
    logic [31:0] data;
    bit error;
    longint unsigned done_edge;

    apb_write(ADDR_IRQ_STATUS, 32'hFF);
    apb_write(ADDR_ERR, 32'h3F);
    apb_expect(ADDR_IRQ_STATUS, 0);
    apb_expect(ADDR_ERR, 0);

    for (int s = 0; s < SRC_AUTO_DROPPED; s++) begin
      source_e source = source_e'(s);
      logic [31:0] mask = 32'h1 << irq_bit(source);

      // A set without an enable leaves irq_o low.
      apb_write(ADDR_IRQ_ENABLE, 32'hFF & ~mask);
      pulse_now[source] = 1'b1;
      wait_pulse_done();
      apb_expect(ADDR_IRQ_STATUS, mask);
      check(!irq, $sformatf("irq_o high with source %s disabled", source.name()));

      // Enabling raises irq_o at the enable's own edge, clearing lowers it at the clear's edge.
      apb_write(ADDR_IRQ_ENABLE, 32'hFF);
      check(irq, $sformatf("irq_o low with source %s enabled", source.name()));
      apb_write(ADDR_IRQ_STATUS, mask);
      check(!irq, $sformatf("irq_o high after clearing %s", source.name()));
      apb_expect(ADDR_IRQ_STATUS, 0);

      // A set at the edge of a clear wins.
      pulse_on_write[source] = 1'b1;
      apb_transfer(1'b1, ADDR_IRQ_STATUS, mask, 4'hf, data, error, done_edge);
      check(pulse_edge == done_edge, "event not at the clear's edge");
      apb_expect(ADDR_IRQ_STATUS, mask);
      check(irq, $sformatf("irq_o low after set-wins of %s", source.name()));

      apb_write(ADDR_IRQ_STATUS, mask);
      apb_expect(ADDR_IRQ_STATUS, 0);
    end

    // Two sources at once, irq_o rises at the edge that sets the enabled one
    apb_write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_BIT_ACQ_DONE);
    pulse_now[SRC_QUAL_LOSS1] = 1'b1;
    pulse_now[SRC_ACQ_DONE]   = 1'b1;
    wait (pulse_now == '0);
    check(!irq, "irq_o before the set edge");
    @(negedge clk);
    check(irq && edge_count == pulse_edge, "irq_o not at the set edge");
    apb_expect(ADDR_IRQ_STATUS, (32'h1 << IRQ_BIT_QUAL_LOSS1) | (32'h1 << IRQ_BIT_ACQ_DONE));
    apb_write(ADDR_IRQ_STATUS, 32'hFF);
    apb_write(ADDR_IRQ_ENABLE, 32'h0);

    // ERR.AUTO_DROPPED
    pulse_now[SRC_AUTO_DROPPED] = 1'b1;
    wait_pulse_done();
    apb_expect(ADDR_ERR, 32'h1 << ERR_BIT_AUTO_DROPPED);
    pulse_on_write[SRC_AUTO_DROPPED] = 1'b1;
    apb_write(ADDR_ERR, 32'h1 << ERR_BIT_AUTO_DROPPED);
    apb_expect(ADDR_ERR, 32'h1 << ERR_BIT_AUTO_DROPPED);
    apb_write(ADDR_ERR, 32'h1 << ERR_BIT_AUTO_DROPPED);
    apb_expect(ADDR_ERR, 0);
  endtask

  // CAPTURE CONTROL
  task automatic capture_control();
    logic [31:0] data;
    bit error;
    longint unsigned done_edge;
    int unsigned count_before;

    // Idle write with ARM 0 only stores AT_SYNC and SOURCE.
    capture_status.running = 1'b0;
    capture_status.done    = 1'b0;
    apb_write(ADDR_CAPTURE_CTRL, 32'h6);
    check(arm_count == 0, "CAPTURE_CTRL write with ARM 0 armed");
    apb_expect(ADDR_CAPTURE_CTRL, 32'h6);
    check(capture_cmd.at_sync && capture_cmd.source, "AT_SYNC and SOURCE on the command port");
    apb_write(ADDR_CAPTURE_CTRL, 32'h2);
    apb_expect(ADDR_CAPTURE_CTRL, 32'h2);

    // ARM 1 while idle: one pulse in the cycle after the completing edge, with the new fields.
    // DONE is read-only, so a write of bit 8 is accepted and ignored.
    count_before = arm_count;
    apb_transfer(1'b1, ADDR_CAPTURE_CTRL, 32'h105, 4'hf, data, error, done_edge);
    repeat (2) @(negedge clk);
    check(!error, "arming write refused");
    check(arm_count == count_before + 1, "arm pulse count");
    check(arm_edge == done_edge, "arm pulse edge");
    check(!arm_cmd.at_sync && arm_cmd.source, "arm pulse fields");
    apb_expect(ADDR_CAPTURE_CTRL, 32'h4);

    // Read-back of the capture state
    capture_status.running = 1'b1;
    apb_expect(ADDR_CAPTURE_CTRL, 32'h5);

    // Any write while running is refused with ERR.CAPTURE_REFUSED and changes nothing.
    count_before = arm_count;
    apb_write(ADDR_CAPTURE_CTRL, 32'h3);
    apb_write(ADDR_CAPTURE_CTRL, 32'h0);
    repeat (2) @(negedge clk);
    check(arm_count == count_before, "a write while running armed the capture");
    apb_expect(ADDR_ERR, 32'h1 << ERR_BIT_CAPTURE_REFUSED);
    apb_expect(ADDR_CAPTURE_CTRL, 32'h5);
    check(!capture_cmd.at_sync && capture_cmd.source, "fields changed by a refused write");
    apb_write(ADDR_ERR, 32'h1 << ERR_BIT_CAPTURE_REFUSED);
    apb_expect(ADDR_ERR, 0);

    capture_status.running = 1'b0;
    capture_status.done    = 1'b1;
    apb_expect(ADDR_CAPTURE_CTRL, 32'h104);
  endtask

  // CAPTURE READS
  task automatic capture_reads_check();
    logic [31:0] data;
    int unsigned tuser_words = (M + 2 + 31) / 32;
    int unsigned count_before;

    capture_status.done = 1'b0;
    apb_read(capture_addr(5, 0), data, 1'b1);
    apb_read(capture_addr(200, 16), data, 1'b1);

    capture_status.done = 1'b1;
    for (int round = 0; round < 200; round++) begin
      int f = $urandom_range(0, 255);
      int w = $urandom_range(0, 31);
      bit legal = (w < M / 2) || (w >= 16 && w < 16 + tuser_words);
      count_before = capture_reads;
      apb_read(capture_addr(f, w), data, !legal);
      if (legal) begin
        check(capture_reads == count_before + 1, "capture read not issued once");
        check(read_frame == 8'(f) && read_word == 5'(w), "capture read frame or word");
        check(data == capture_word(8'(f), 5'(w)), $sformatf(
              "capture data of frame %0d word %0d: 0x%08h", f, w, data));
      end
    end
    for (int f = 0; f < 256; f += 85) begin
      apb_expect(capture_addr(f, 16), capture_word(8'(f), 5'd16));
      apb_expect(capture_addr(f, M / 2 - 1), capture_word(8'(f), 5'(M / 2 - 1)));
    end
    capture_status.done = 1'b0;
  endtask

  // RUN
  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    ingest_status = '0;
    ctx_status = '0;
    trim_status = '0;
    qual_status = '0;
    cal_status = '0;
    msd_state = '0;
    og_state = '0;
    auto_status = '0;
    capture_status = '0;
    pulse_now = '0;
    pulse_on_write = '0;
    snap_drive = 1'b0;
    edge_count = 0;
    errors = 0;
    checks = 0;

    reset_dut();
    reset_values();
    decode_errors();
    range_checks();
    random_config(6);
    reference_change();
    status_registers();
    snapshot_coherence();
    interrupts();
    capture_control();
    capture_reads_check();

    // Hardware reset returns every register to its reset value.
    reset_dut();
    reset_values();

    finish_test();
  end

endmodule
