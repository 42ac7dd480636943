// APB4 register file, error and interrupt flags, and the command links to the units.
module tic_csr
  import tic_pkg::*;
  import tic_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_AW-1:0] paddr_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pslverr_o,

    // UNITS
    output ingest_cfg_t    ingest_cfg_o,
    input  ingest_status_t ingest_status_i,
    output ctx_cmd_t       ctx_cmd_o,
    input  ctx_status_t    ctx_status_i,
    output trim_cmd_t      trim_cmd_o,
    input  trim_status_t   trim_status_i,

    // CALIBRATION PLANE
    output cal_cfg_t                     cal_cfg_o,
    input  qual_status_t                 qual_status_i,
    input  cal_status_t                  cal_status_i,
    input  msd_state_t                   msd_state_i,
    input  og_state_t                    og_state_i,
    input  logic                         auto_dropped_i,
    output capture_cmd_t                 capture_cmd_o,
    input  capture_status_t              capture_status_i,
    output capture_read_t                capture_read_o,
    input  logic            [APB_DW-1:0] capture_rdata_i,

    output logic irq_o
);

  // ACCESS PHASE
  logic                            access_start;
  logic                            pready_q;
  csr_sel_e                        sel_d;
  csr_sel_e                        sel_q;
  lane_idx_t                       lane_q;
  logic                            write_q;
  logic       [        APB_DW-1:0] wdata_q;
  logic                            write_ok;
  logic                            decode_err_d;
  logic                            decode_err_q;
  logic                            map_locked;
  logic                            slverr;
  logic                            write_fire;
  logic       [        APB_DW-1:0] read_data;

  // REGISTER STATE
  logic                            freeze_q;
  mode_e                           mode_target_q;
  logic                            mode_at_sync_q;
  logic       [      SETTLE_W-1:0] settle_q;
  pattern_e                        pattern_q;
  err_reg_t                        err_q;
  err_reg_t                        err_d;
  err_reg_t                        err_set;
  logic       [          IRQS-1:0] irq_status_q;
  logic       [          IRQS-1:0] irq_status_d;
  logic       [          IRQS-1:0] irq_set;
  logic       [          IRQS-1:0] irq_enable_q;
  logic       [          IRQS-1:0] irq_enable_d;
  logic                            irq_q;
  logic       [         LANES-1:0] pattern_err_prev_q;
  lane_map_t  [         MODES-1:0] lane_map_q;
  logic       [         MODES-1:0] map_ok_d;
  logic       [         MODES-1:0] map_ok_q;
  trim_code_t [         LANES-1:0] stage_code_q;
  logic                            capture_at_sync_q;
  logic                            capture_source_q;

  // ACTION PULSES
  logic                            stage_we_q;
  logic                            apply_req_q;
  logic                            switch_req_q;
  logic                            cal_reset_q;
  logic                            move_req_q;
  logic                            step_we_q;
  logic                            capture_arm_q;
  logic                            ref_change;

  // ADDRESS DECODE
  logic       [ ARRAY_INDEX_W-1:0] array_index;
  logic                            control_space;
  logic                            array_space;
  logic                            capture_space;
  logic       [CAPTURE_WORD_W-1:0] capture_word;
  logic                            capture_word_ok;
  logic                            cal_hit;
  logic                            cal_writable;
  logic                            snap_hit;
  logic                            snap_writable;

  assign array_index = paddr_i[2+:ARRAY_INDEX_W];
  assign control_space = paddr_i[APB_AW-1:2+CONTROL_INDEX_W] == '0;
  assign array_space = (paddr_i[APB_AW-1:ARRAY_BLOCK_LSB+ARRAY_BLOCK_W] == '0)
      && (32'(array_index) < LANES);

  // The capture window 0x4000 to 0xBFFF is where address bits 15 and 14 differ.
  assign capture_space = paddr_i[APB_AW-1] ^ paddr_i[APB_AW-2];
  assign capture_word = paddr_i[CAPTURE_WORD_LSB+:CAPTURE_WORD_W];
  assign capture_word_ok = (32'(capture_word) < CAPTURE_DATA_WORDS)
      || ((32'(capture_word) >= CAPTURE_TUSER_WORD)
          && (32'(capture_word) < CAPTURE_TUSER_WORD + CAPTURE_TUSER_WORDS));

  always_comb begin
    sel_d = SEL_NONE;
    if (control_space) begin
      case (paddr_i[2+:CONTROL_INDEX_W])
        WORD_ID:           sel_d = SEL_ID;
        WORD_CTRL:         sel_d = SEL_CTRL;
        WORD_STATUS:       sel_d = SEL_STATUS;
        WORD_MODE:         sel_d = SEL_MODE;
        WORD_APPLY:        sel_d = SEL_APPLY;
        WORD_TRIM_CTRL:    sel_d = SEL_TRIM_CTRL;
        WORD_TRIM_MOVE:    sel_d = SEL_TRIM_MOVE;
        WORD_ERR:          sel_d = SEL_ERR;
        WORD_IRQ_STATUS:   sel_d = SEL_IRQ_STATUS;
        WORD_IRQ_ENABLE:   sel_d = SEL_IRQ_ENABLE;
        WORD_PATTERN:      sel_d = SEL_PATTERN;
        WORD_PATTERN_ERR:  sel_d = SEL_PATTERN_ERR;
        WORD_OVR_STATUS:   sel_d = SEL_OVR_STATUS;
        WORD_CAPTURE_CTRL: sel_d = SEL_CAPTURE_CTRL;
        default:           sel_d = SEL_NONE;
      endcase
    end else if (array_space) begin
      case (paddr_i[ARRAY_BLOCK_LSB+:ARRAY_BLOCK_W])
        BLOCK_PATTERN_COUNT:   sel_d = SEL_PATTERN_COUNT;
        BLOCK_OVR_COUNT:       sel_d = SEL_OVR_COUNT;
        BLOCK_LANE_MAP_SINGLE: sel_d = SEL_LANE_MAP_SINGLE;
        BLOCK_LANE_MAP_DUAL:   sel_d = SEL_LANE_MAP_DUAL;
        BLOCK_OFFSET_STAGE:    sel_d = SEL_OFFSET_STAGE;
        BLOCK_GAIN_STAGE:      sel_d = SEL_GAIN_STAGE;
        BLOCK_SKEW_STAGE:      sel_d = SEL_SKEW_STAGE;
        BLOCK_ESQ_STAGE:       sel_d = SEL_ESQ_STAGE;
        BLOCK_OFFSET:          sel_d = SEL_OFFSET;
        BLOCK_GAIN:            sel_d = SEL_GAIN;
        BLOCK_SKEW:            sel_d = SEL_SKEW;
        BLOCK_ESQ:             sel_d = SEL_ESQ;
        BLOCK_TRIM_STAGE:      sel_d = SEL_TRIM_STAGE;
        BLOCK_TRIM_CODE:       sel_d = SEL_TRIM_CODE;
        BLOCK_TRIM_STEP:       sel_d = SEL_TRIM_STEP;
        default:               sel_d = SEL_NONE;
      endcase
    end else if (cal_hit) begin
      sel_d = SEL_CAL;
    end else if (snap_hit) begin
      sel_d = SEL_SNAP;
    end else if (capture_space && capture_word_ok) begin
      sel_d = SEL_CAPTURE;
    end
  end

  // WRITE CHECK
  logic  outside_zero;
  logic  offset_extended;
  logic  word_extended;
  skew_t skew_value;
  logic  skew_in_range;
  logic  step_in_range;
  logic  settle_in_range;

  assign offset_extended = (&pwdata_i[APB_DW-1:OFFSET_W-1]) || (~|pwdata_i[APB_DW-1:OFFSET_W-1]);
  assign word_extended = (&pwdata_i[APB_DW-1:SKEW_W-1]) || (~|pwdata_i[APB_DW-1:SKEW_W-1]);
  assign skew_value = skew_t'(pwdata_i[SKEW_W-1:0]);
  assign skew_in_range = (skew_value >= SKEW_MIN) && (skew_value <= SKEW_MAX);
  assign step_in_range = pwdata_i[STEP_W-1:0] >= STEP_MIN;
  assign settle_in_range = (pwdata_i[SETTLE_W-1:0] >= SETTLE_MIN)
      && (pwdata_i[SETTLE_W-1:0] <= SETTLE_MAX);

  always_comb begin
    outside_zero = 1'b0;
    case (sel_d)
      SEL_CTRL:                               outside_zero = (pwdata_i & ~CTRL_MASK) == '0;
      SEL_MODE:                               outside_zero = (pwdata_i & ~MODE_MASK) == '0;
      SEL_APPLY:                              outside_zero = (pwdata_i & ~APPLY_MASK) == '0;
      SEL_TRIM_CTRL:                          outside_zero = (pwdata_i & ~TRIM_CTRL_MASK) == '0;
      SEL_TRIM_MOVE:                          outside_zero = (pwdata_i & ~TRIM_MOVE_MASK) == '0;
      SEL_ERR:                                outside_zero = (pwdata_i & ~ERR_MASK) == '0;
      SEL_IRQ_STATUS, SEL_IRQ_ENABLE:         outside_zero = (pwdata_i & ~IRQ_MASK) == '0;
      SEL_PATTERN:                            outside_zero = (pwdata_i & ~PATTERN_MASK) == '0;
      SEL_PATTERN_ERR, SEL_OVR_STATUS:        outside_zero = (pwdata_i & ~LANE_MASK) == '0;
      SEL_LANE_MAP_SINGLE, SEL_LANE_MAP_DUAL: outside_zero = (pwdata_i & ~LANE_MAP_MASK) == '0;
      SEL_TRIM_STAGE:                         outside_zero = (pwdata_i & ~TRIM_CODE_MASK) == '0;
      SEL_TRIM_STEP:                          outside_zero = (pwdata_i & ~STEP_MASK) == '0;
      SEL_CAPTURE_CTRL:                       outside_zero = (pwdata_i & ~CAPTURE_CTRL_MASK) == '0;
      default:                                outside_zero = 1'b0;
    endcase
  end

  always_comb begin
    case (sel_d)
      SEL_CTRL, SEL_MODE, SEL_APPLY, SEL_TRIM_MOVE, SEL_ERR, SEL_IRQ_STATUS, SEL_IRQ_ENABLE,
          SEL_PATTERN_ERR, SEL_OVR_STATUS, SEL_LANE_MAP_SINGLE, SEL_LANE_MAP_DUAL,
          SEL_TRIM_STAGE, SEL_CAPTURE_CTRL:
      write_ok = outside_zero;
      SEL_TRIM_CTRL: write_ok = outside_zero && settle_in_range;
      SEL_PATTERN: write_ok = outside_zero && (pwdata_i[1:0] != 2'd3);
      SEL_TRIM_STEP: write_ok = outside_zero && step_in_range;
      SEL_OFFSET_STAGE: write_ok = offset_extended;
      SEL_GAIN_STAGE: write_ok = word_extended;
      SEL_SKEW_STAGE: write_ok = word_extended && skew_in_range;
      SEL_CAL: write_ok = cal_writable;
      SEL_SNAP: write_ok = snap_writable;
      default: write_ok = 1'b0;
    endcase
  end

  assign decode_err_d = (sel_d == SEL_NONE) || (pwrite_i && ((pstrb_i != '1) || !write_ok));

  // TRANSFER
  // Every transfer takes one wait state. The decode is registered in the first access cycle and
  // the read mux runs in the second, so the mux never sees the raw address.
  assign access_start = psel_i && penable_i && !pready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      sel_q    <= SEL_NONE;
      lane_q   <= '0;
      write_q  <= 1'b0;
      wdata_q  <= '0;
      decode_err_q <= 1'b0;
    end else begin
      pready_q <= access_start;
      if (access_start) begin
        sel_q    <= sel_d;
        lane_q   <= paddr_i[2+:LANE_W];
        write_q  <= pwrite_i;
        wdata_q  <= pwdata_i;
        decode_err_q <= decode_err_d;
      end
    end
  end

  // The running mode can change between the two access cycles, so the lane-map lock is checked
  // in the completing cycle against the mode of that cycle. Every map is locked while a switch is
  // pending, because the switch takes the target's map as it stands on the switch slot.
  assign map_locked = write_q
      && (((sel_q == SEL_LANE_MAP_SINGLE)
           && ((ctx_status_i.mode == MODE_SINGLE) || ctx_status_i.switch_pending))
       || ((sel_q == SEL_LANE_MAP_DUAL)
           && ((ctx_status_i.mode == MODE_DUAL) || ctx_status_i.switch_pending)));

  // The capture buffer can be read only once a capture has finished, and DONE is checked as it
  // stands in the completing cycle.
  logic capture_unready;

  assign capture_unready = (sel_q == SEL_CAPTURE) && !capture_status_i.done;
  assign slverr = decode_err_q || map_locked || capture_unready;
  assign write_fire = pready_q && write_q && !slverr;

  // The lane-map lock refuses writes only, so the read gate leaves it out and the running mode
  // stays off the read data path.
  logic read_ok;

  assign read_ok   = pready_q && !write_q && !decode_err_q && !capture_unready;

  assign pready_o  = pready_q;
  assign pslverr_o = pready_q && slverr;
  assign prdata_o  = read_ok ? read_data : '0;

  // WRITE STROBES
  logic  ctrl_we;
  logic  mode_we;
  logic  apply_we;
  logic  trim_ctrl_we;
  logic  trim_move_we;
  logic  err_we;
  logic  irq_status_we;
  logic  irq_enable_we;
  logic  pattern_we;
  logic  pattern_err_we;
  logic  ovr_status_we;
  logic  lane_map_we;
  logic  stage_we;
  logic  trim_stage_we;
  logic  trim_step_we;
  logic  capture_ctrl_we;
  logic  capture_refused;
  logic  cal_we;
  logic  snap_we;
  mode_e lane_map_mode;
  logic  apply_any;

  assign ctrl_we = write_fire && (sel_q == SEL_CTRL);
  assign mode_we = write_fire && (sel_q == SEL_MODE);
  assign apply_we = write_fire && (sel_q == SEL_APPLY);
  assign trim_ctrl_we = write_fire && (sel_q == SEL_TRIM_CTRL);
  assign trim_move_we = write_fire && (sel_q == SEL_TRIM_MOVE);
  assign err_we = write_fire && (sel_q == SEL_ERR);
  assign irq_status_we = write_fire && (sel_q == SEL_IRQ_STATUS);
  assign irq_enable_we = write_fire && (sel_q == SEL_IRQ_ENABLE);
  assign pattern_we = write_fire && (sel_q == SEL_PATTERN);
  assign pattern_err_we = write_fire && (sel_q == SEL_PATTERN_ERR);
  assign ovr_status_we = write_fire && (sel_q == SEL_OVR_STATUS);
  assign lane_map_we = write_fire
      && ((sel_q == SEL_LANE_MAP_SINGLE) || (sel_q == SEL_LANE_MAP_DUAL));
  assign stage_we = write_fire
      && ((sel_q == SEL_OFFSET_STAGE) || (sel_q == SEL_GAIN_STAGE) || (sel_q == SEL_SKEW_STAGE));
  assign trim_stage_we = write_fire && (sel_q == SEL_TRIM_STAGE);
  assign trim_step_we = write_fire && (sel_q == SEL_TRIM_STEP);
  assign capture_ctrl_we = write_fire && (sel_q == SEL_CAPTURE_CTRL) && !capture_status_i.running;
  assign capture_refused = write_fire && (sel_q == SEL_CAPTURE_CTRL) && capture_status_i.running;
  assign cal_we = write_fire && (sel_q == SEL_CAL);
  assign snap_we = write_fire && (sel_q == SEL_SNAP);

  assign lane_map_mode = (sel_q == SEL_LANE_MAP_DUAL) ? MODE_DUAL : MODE_SINGLE;
  assign apply_any = wdata_q[APPLY_OFFSET] || wdata_q[APPLY_GAIN] || wdata_q[APPLY_SKEW];

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_q          <= 1'b0;
      mode_target_q     <= MODE_SINGLE;
      mode_at_sync_q    <= 1'b0;
      settle_q          <= SETTLE_RESET;
      pattern_q         <= PATTERN_OFF;
      irq_enable_q      <= '0;
      capture_at_sync_q <= 1'b0;
      capture_source_q  <= 1'b0;
    end else begin
      if (ctrl_we) begin
        freeze_q <= wdata_q[0];
      end
      if (mode_we) begin
        mode_target_q  <= mode_e'(wdata_q[0]);
        mode_at_sync_q <= wdata_q[1];
      end
      if (trim_ctrl_we) begin
        settle_q <= wdata_q[SETTLE_W-1:0];
      end
      if (pattern_we) begin
        pattern_q <= pattern_e'(wdata_q[1:0]);
      end
      irq_enable_q <= irq_enable_d;
      if (capture_ctrl_we) begin
        capture_at_sync_q <= wdata_q[CAPTURE_AT_SYNC];
        capture_source_q  <= wdata_q[CAPTURE_SOURCE];
      end
    end
  end

  assign irq_enable_d = irq_enable_we ? wdata_q[IRQS-1:0] : irq_enable_q;

  // LANE MAPS AND TRIM STAGING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned mode = 0; mode < MODES; mode++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          lane_map_q[mode][lane] <= lane_idx_t'(lane);
        end
      end
      stage_code_q <= {LANES{TRIM_RESET}};
    end else begin
      if (lane_map_we) begin
        lane_map_q[lane_map_mode][lane_q] <= wdata_q[LANE_W-1:0];
      end
      if (trim_stage_we) begin
        stage_code_q[lane_q] <= wdata_q[TRIM_W-1:0];
      end
    end
  end

  // PERMUTATION CHECK
  logic [MODES-1:0][LANES-1:0] covered;

  always_comb begin
    covered = '0;
    for (int unsigned mode = 0; mode < MODES; mode++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        covered[mode][lane_map_q[mode][lane]] = 1'b1;
      end
      map_ok_d[mode] = &covered[mode];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_ok_q <= '1;
    end else begin
      map_ok_q <= map_ok_d;
    end
  end

  // ERROR AND INTERRUPT FLAGS
  // A hardware set in the same cycle as a software clear wins, so no event is lost.
  always_comb begin
    err_set = '0;
    err_set.apply_refused = ctx_status_i.apply_refused;
    err_set.switch_refused = ctx_status_i.switch_refused;
    err_set.move_refused = trim_status_i.move_refused;
    err_set.sync_held = ctx_status_i.sync_held;
    err_set.capture_refused = capture_refused;
    err_set.auto_dropped = auto_dropped_i;

    irq_set = '0;
    irq_set[IRQ_QUAL_LOSS0] = qual_status_i.loss[0];
    irq_set[IRQ_QUAL_LOSS1] = qual_status_i.loss[1];
    irq_set[IRQ_EST_RANGE] = cal_status_i.est_range;
    irq_set[IRQ_TRIM_RAIL] = trim_status_i.rail || cal_status_i.rail;
    irq_set[IRQ_PATTERN] = |(ingest_status_i.pattern_err & ~pattern_err_prev_q);
    irq_set[IRQ_CAPTURE] = capture_status_i.done_pulse;
    irq_set[IRQ_SWITCH_DONE] = ctx_status_i.switch_done;
    irq_set[IRQ_ACQ_DONE] = cal_status_i.acq_done;
  end

  assign err_d = (err_q & ~(err_we ? err_reg_t'(wdata_q[ERR_W-1:0]) : '0)) | err_set;
  assign irq_status_d = (irq_status_q & ~(irq_status_we ? wdata_q[IRQS-1:0] : '0)) | irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q              <= '0;
      irq_status_q       <= '0;
      irq_q              <= 1'b0;
      pattern_err_prev_q <= '0;
    end else begin
      err_q              <= err_d;
      irq_status_q       <= irq_status_d;
      irq_q              <= |(irq_status_d & irq_enable_d);
      pattern_err_prev_q <= ingest_status_i.pattern_err;
    end
  end

  assign irq_o = irq_q;

  // ACTIONS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_we_q   <= 1'b0;
      apply_req_q  <= 1'b0;
      switch_req_q <= 1'b0;
      cal_reset_q  <= 1'b0;
      move_req_q   <= 1'b0;
      step_we_q    <= 1'b0;
      capture_arm_q <= 1'b0;
    end else begin
      stage_we_q   <= stage_we;
      apply_req_q  <= apply_we && apply_any;
      switch_req_q <= mode_we;
      cal_reset_q  <= ctrl_we && wdata_q[1];
      move_req_q   <= trim_move_we && wdata_q[0];
      step_we_q    <= trim_step_we;
      capture_arm_q <= capture_ctrl_we && wdata_q[CAPTURE_ARM];
    end
  end

  // UNIT COMMANDS
  // The data of a pulse is the registered write data, which holds until the next transfer's
  // first access cycle and so is stable for the whole pulse.
  coef_field_e stage_field;

  always_comb begin
    case (sel_q)
      SEL_GAIN_STAGE: stage_field = FIELD_GAIN;
      SEL_SKEW_STAGE: stage_field = FIELD_SKEW;
      default:        stage_field = FIELD_OFFSET;
    endcase
  end

  always_comb begin
    ingest_cfg_o               = '0;
    ingest_cfg_o.pattern       = pattern_q;
    // The checker clears act in the completing cycle, so a W1C write at edge k meets a checker
    // event at the same edge and the event wins, as for the other W1C registers.
    ingest_cfg_o.pattern_clear = pattern_err_we ? wdata_q[LANES-1:0] : '0;
    ingest_cfg_o.ovr_clear     = ovr_status_we ? wdata_q[LANES-1:0] : '0;
    ingest_cfg_o.lane_map      = lane_map_q;

    ctx_cmd_o                  = '0;
    ctx_cmd_o.stage_we         = stage_we_q;
    ctx_cmd_o.stage_field      = stage_field;
    ctx_cmd_o.stage_lane       = lane_q;
    ctx_cmd_o.stage_data       = wdata_q[15:0];
    ctx_cmd_o.apply_req        = apply_req_q;
    ctx_cmd_o.apply_offset     = wdata_q[APPLY_OFFSET];
    ctx_cmd_o.apply_gain       = wdata_q[APPLY_GAIN];
    ctx_cmd_o.apply_skew       = wdata_q[APPLY_SKEW];
    ctx_cmd_o.apply_at_sync    = wdata_q[APPLY_AT_SYNC];
    ctx_cmd_o.switch_req       = switch_req_q;
    ctx_cmd_o.switch_mode      = mode_target_q;
    ctx_cmd_o.switch_at_sync   = mode_at_sync_q;
    ctx_cmd_o.map_ok           = map_ok_q;
    ctx_cmd_o.freeze           = freeze_q;
    ctx_cmd_o.cal_reset_req    = cal_reset_q;
    ctx_cmd_o.ref_change       = ref_change;

    trim_cmd_o                 = '0;
    trim_cmd_o.freeze          = freeze_q;
    trim_cmd_o.settle          = settle_q;
    trim_cmd_o.stage_code      = stage_code_q;
    trim_cmd_o.move_req        = move_req_q;
    trim_cmd_o.step_we         = step_we_q;
    trim_cmd_o.step_lane       = lane_q;
    trim_cmd_o.step_data       = wdata_q[STEP_W-1:0];

    capture_cmd_o              = '0;
    capture_cmd_o.arm          = capture_arm_q;
    capture_cmd_o.at_sync      = capture_at_sync_q;
    capture_cmd_o.source       = capture_source_q;
  end

  // The buffer is read in the first access cycle, so its data is ready in the completing one.
  always_comb begin
    capture_read_o       = '0;
    capture_read_o.read  = access_start && !pwrite_i && (sel_d == SEL_CAPTURE);
    capture_read_o.frame = {paddr_i[APB_AW-1], paddr_i[CAPTURE_FRAME_LSB+:CAPTURE_FRAME_W-1]};
    capture_read_o.word  = capture_word;
  end

  // CALIBRATION PLANE REGISTERS
  logic [APB_DW-1:0] cal_read_data;
  logic [APB_DW-1:0] snap_read_data;

  tic_csr_cal u_cal (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .access_i         (access_start),
      .addr_i           (paddr_i[APB_AW-1:2]),
      .wdata_i          (pwdata_i),
      .hit_o            (cal_hit),
      .writable_o       (cal_writable),
      .write_i          (cal_we),
      .write_data_i     (wdata_q),
      .read_data_o      (cal_read_data),
      .qual_status_i    (qual_status_i),
      .cal_status_i     (cal_status_i),
      .committed_valid_i(msd_state_i.valid),
      .cfg_o            (cal_cfg_o),
      .ref_change_o     (ref_change)
  );

  tic_csr_snap u_snap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .access_i    (access_start),
      .addr_i      (paddr_i[APB_AW-1:2]),
      .wdata_i     (pwdata_i),
      .hit_o       (snap_hit),
      .writable_o  (snap_writable),
      .write_i     (snap_we),
      .write_data_i(wdata_q),
      .read_data_o (snap_read_data),
      .msd_i       (msd_state_i.msd),
      .valid_i     (msd_state_i.valid),
      .power_i     (og_state_i.power),
      .mean_i      (og_state_i.mean),
      .variance_i  (qual_status_i.variance)
  );

  // Protection and the byte address are ignored, because every register is a whole word. The
  // eligible-slot counts of the committed MSD state are not registers.
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0], msd_state_i.count};

  // READ MUX
  function automatic logic [APB_DW-1:0] lane_word(logic [LANES-1:0] lanes);
    lane_word = '0;
    lane_word[LANES-1:0] = lanes;
  endfunction

  id_reg_t id_word;
  status_reg_t status_word;
  mode_reg_t mode_word;
  capture_ctrl_reg_t capture_ctrl_word;

  always_comb begin
    id_word = '{magic: ID_MAGIC, lanes: 8'(LANES), major: ID_MAJOR, minor: ID_MINOR};

    status_word = '0;
    status_word.mode = ctx_status_i.mode;
    status_word.switch_pending = ctx_status_i.switch_pending;
    status_word.apply_pending = ctx_status_i.apply_pending;
    status_word.freeze_ack = freeze_q && !trim_status_i.event_pending;
    status_word.trim_busy = trim_status_i.event_pending;
    status_word.bank = ctx_status_i.bank;
    status_word.free_banks = ctx_status_i.free_banks;

    mode_word = '0;
    mode_word.target = mode_target_q;
    mode_word.at_sync = mode_at_sync_q;

    capture_ctrl_word = '0;
    capture_ctrl_word.arm = capture_status_i.running;
    capture_ctrl_word.at_sync = capture_at_sync_q;
    capture_ctrl_word.source = capture_source_q;
    capture_ctrl_word.done = capture_status_i.done;
  end

  // The working-set word of every mode is picked by field and lane first, so the running mode
  // selects between two words at the end of the read path instead of steering every lane.
  logic [MODES-1:0][APB_DW-1:0] work_word;

  always_comb begin
    for (int unsigned mode = 0; mode < MODES; mode++) begin
      case (sel_q)
        SEL_OFFSET: work_word[mode] = APB_DW'(ctx_status_i.work_sets[mode][lane_q].offset);
        SEL_GAIN:   work_word[mode] = APB_DW'(ctx_status_i.work_sets[mode][lane_q].gain);
        SEL_SKEW:   work_word[mode] = APB_DW'(ctx_status_i.work_sets[mode][lane_q].skew);
        default:    work_word[mode] = APB_DW'(ctx_status_i.work_sets[mode][lane_q].esq);
      endcase
    end
  end

  // Signed fields are widened through their signed types, so they read back sign extended.
  always_comb begin
    case (sel_q)
      SEL_ID:              read_data = id_word;
      SEL_CTRL:            read_data = APB_DW'(freeze_q);
      SEL_STATUS:          read_data = status_word;
      SEL_MODE:            read_data = mode_word;
      SEL_TRIM_CTRL:       read_data = APB_DW'(settle_q);
      SEL_ERR:             read_data = APB_DW'(err_q);
      SEL_IRQ_STATUS:      read_data = APB_DW'(irq_status_q);
      SEL_IRQ_ENABLE:      read_data = APB_DW'(irq_enable_q);
      SEL_PATTERN:         read_data = APB_DW'(pattern_q);
      SEL_PATTERN_ERR:     read_data = lane_word(ingest_status_i.pattern_err);
      SEL_OVR_STATUS:      read_data = lane_word(ingest_status_i.ovr_sticky);
      SEL_PATTERN_COUNT:   read_data = APB_DW'(ingest_status_i.pattern_count[lane_q]);
      SEL_OVR_COUNT:       read_data = APB_DW'(ingest_status_i.ovr_count[lane_q]);
      SEL_LANE_MAP_SINGLE: read_data = APB_DW'(lane_map_q[MODE_SINGLE][lane_q]);
      SEL_LANE_MAP_DUAL:   read_data = APB_DW'(lane_map_q[MODE_DUAL][lane_q]);
      SEL_OFFSET_STAGE:    read_data = APB_DW'(ctx_status_i.stage_set[lane_q].offset);
      SEL_GAIN_STAGE:      read_data = APB_DW'(ctx_status_i.stage_set[lane_q].gain);
      SEL_SKEW_STAGE:      read_data = APB_DW'(ctx_status_i.stage_set[lane_q].skew);
      SEL_ESQ_STAGE:       read_data = APB_DW'(ctx_status_i.stage_set[lane_q].esq);
      SEL_OFFSET:          read_data = work_word[ctx_status_i.mode];
      SEL_GAIN:            read_data = work_word[ctx_status_i.mode];
      SEL_SKEW:            read_data = work_word[ctx_status_i.mode];
      SEL_ESQ:             read_data = work_word[ctx_status_i.mode];
      SEL_TRIM_STAGE:      read_data = APB_DW'(stage_code_q[lane_q]);
      SEL_TRIM_CODE:       read_data = APB_DW'(trim_status_i.code[lane_q]);
      SEL_TRIM_STEP:       read_data = APB_DW'(trim_status_i.step[lane_q]);
      SEL_CAPTURE_CTRL:    read_data = capture_ctrl_word;
      SEL_CAL:             read_data = cal_read_data;
      SEL_SNAP:            read_data = snap_read_data;
      SEL_CAPTURE:         read_data = capture_rdata_i;
      default:             read_data = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_CSR_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  logic [7:0] pulses;
  logic       in_access;
  logic       request_held;

  assign pulses = {
    stage_we_q,
    apply_req_q,
    switch_req_q,
    cal_reset_q,
    move_req_q,
    step_we_q,
    capture_arm_q,
    ref_change
  };
  assign in_access = psel_i && penable_i;
  assign request_held = psel_i && !(penable_i && pready_o);

  // APB protocol
  `TIC_CSR_ASSERT(a_apb_enable_needs_select, penable_i |-> psel_i)
  `TIC_CSR_ASSERT(a_apb_setup_then_access, (psel_i && !penable_i) |=> in_access)
  `TIC_CSR_ASSERT(a_apb_access_after_setup, $rose(penable_i) |-> $past(psel_i))
  `TIC_CSR_ASSERT(a_apb_stable_request, request_held |=> $stable({paddr_i, pwrite_i}))
  `TIC_CSR_ASSERT(a_apb_stable_write, (request_held && pwrite_i) |=> $stable({pwdata_i, pstrb_i}))
  `TIC_CSR_ASSERT(a_apb_idle_after_complete, (penable_i && pready_o) |=> !penable_i)

  // Response timing
  `TIC_CSR_ASSERT(a_ready_one_wait, (in_access && !pready_o) |=> pready_o)
  `TIC_CSR_ASSERT(a_ready_in_access, pready_o |-> (in_access && $past(in_access)))
  `TIC_CSR_ASSERT(a_no_ready_first_access, $rose(penable_i) |-> !pready_o)
  `TIC_CSR_ASSERT(a_error_with_ready, pslverr_o |-> pready_o)
  `TIC_CSR_ASSERT(a_data_only_on_read, !(pready_o && !pwrite_i) |-> (prdata_o == '0))

  // Action pulses
  `TIC_CSR_ASSERT(a_pulses_single, (pulses != '0) |=> ((pulses & $past(pulses)) == '0))
  `TIC_CSR_ASSERT(a_pulse_after_write, (pulses != '0) |-> $past(write_fire))
  `TIC_CSR_ASSERT(a_one_action_per_write, $onehot0(pulses))
  `TIC_CSR_ASSERT(a_apply_has_field, apply_req_q |-> apply_any)
  `TIC_CSR_ASSERT(a_arm_when_idle, capture_arm_q |-> !capture_status_i.running)

  // Capture buffer
  `TIC_CSR_ASSERT(a_capture_read_in_first_cycle,
                  capture_read_o.read |-> (access_start && !pwrite_i))
  `TIC_CSR_ASSERT(a_capture_done_not_running, capture_status_i.done |-> !capture_status_i.running)
  `TIC_CSR_ASSERT(a_refused_only_running, capture_refused |-> capture_status_i.running)

  // Register invariants
  `TIC_CSR_ASSERT(a_settle_in_range, (settle_q >= SETTLE_MIN) && (settle_q <= SETTLE_MAX))
  `TIC_CSR_ASSERT(a_pattern_defined, pattern_q != pattern_e'(2'd3))
  `TIC_CSR_ASSERT(a_irq_follows_flags, irq_o == |(irq_status_q & irq_enable_q))

  // Working-set read
  `TIC_CSR_ASSERT(a_work_set_running,
                  ctx_status_i.work_sets[ctx_status_i.mode] == ctx_status_i.work_set)

  // Known control
  `TIC_CSR_ASSERT(a_pulses_known, !$isunknown(pulses))
  `TIC_CSR_ASSERT(a_response_known, !$isunknown({pready_o, pslverr_o, irq_o}))
  `TIC_CSR_ASSERT(a_state_known, !$isunknown({freeze_q, map_ok_q, settle_q, sel_q, write_q}))

  `undef TIC_CSR_ASSERT
`endif

endmodule
