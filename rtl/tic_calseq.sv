// Window-end schedule of the calibration plane: calibration states, loop write-backs and event requests.
module tic_calseq
  import tic_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // The shared link structs carry fields for other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  window_t                     window_i,
    input  qual_decision_t              decision_i,
    input  msd_state_t                  msd_i,
    input  acc_t           [ LANES-1:0] power_i,        // W2 of the decided window
    input  og_result_t                  og_result_i,
    input  logic           [GROUPS-1:0] og_taken_i,
    input  ctx_status_t                 ctx_status_i,
    input  ctx_link_t                   ctx_link_i,
    input  epoch_t                      epoch_i,
    input  gen_t                        gen_i,
    input  logic                        freeze_i,
    input  trim_status_t                trim_status_i,
    input  auto_status_t                auto_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output msd_ctrl_t                   msd_ctrl_o,
    output og_run_t                     og_run_o,
    output loop_write_t                 loop_write_o,
    output logic                        loop_commit_o,
    output auto_event_t                 auto_event_o,
    output cal_status_t                 status_o
);

  localparam int unsigned PHASE_W = 9;
  localparam int unsigned WRITES = 3 * LANES;
  localparam int unsigned PASS_W = 4;
  localparam int unsigned SETTLED_W = 8;
  localparam int unsigned LAND_DELAY = LATENCY - 1;  // landing slot until it reaches the tap

  // Cycle numbers after edge E: cycle X is the one that ends with edge E + X + 1.
  localparam logic [PHASE_W-1:0] PHASE_DONE = PHASE_W'(CAL_SUMS);
  localparam logic [PHASE_W-1:0] PHASE_DECIDE = PHASE_W'(CAL_DECIDE - 1);
  localparam logic [PHASE_W-1:0] PHASE_READ = PHASE_W'(CAL_DECIDE);
  localparam logic [PHASE_W-1:0] PHASE_WRITE = PHASE_W'(CAL_WRITE - 2);  // the port stores 2 edges on
  localparam logic [PHASE_W-1:0] PHASE_EVENT = PHASE_W'(CAL_EVENT - 1);

  if ((1 << GEN_W) <= CAL_EVENT || (1 << EPOCH_W) <= CAL_EVENT - CAL_DECIDE) begin : g_span_check
    $error("GEN_W or EPOCH_W wraps within the window schedule");
  end

  typedef enum logic [1:0] {
    PASS_COLLECT = 2'd0,  // block filling, solved on a window that completes it
    PASS_WAIT    = 2'd1   // event accepted, waiting for its landing
  } pass_state_e;

  // SCHEDULE
  logic busy_q;
  logic [PHASE_W-1:0] phase_q;
  logic at_read;
  logic event_cycle;
  logic at_event;
  logic writing;
  logic [PHASE_W-1:0] write_index;

  // Window under work
  logic [GROUPS-1:0] pass_q;
  logic [GROUPS-1:0] loops_q;  // offset and gain loops ran
  logic [GROUPS-1:0] solve_q;  // a pass was solved
  logic [GROUPS-1:0] track_q;  // the tracker ran
  logic live_q;  // generation matched at the read point
  epoch_t epoch_q;
  mode_e mode_q;
  // The window's configuration also holds the thresholds of tic_qual and tic_msd.
  /* verilator lint_off UNUSEDSIGNAL */
  cal_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Contexts
  cal_state_e [MODES-1:0][GROUPS-1:0] state_q;
  pass_state_e [MODES-1:0][GROUPS-1:0] pass_state_q;
  logic [MODES-1:0][GROUPS-1:0][PASS_W-1:0] passes_q;
  logic [MODES-1:0][GROUPS-1:0][SETTLED_W-1:0] settled_q;
  logic [GROUPS-1:0][PASS_W-1:0] pass_limit_q;  // ACQ_PASSES of the window whose event was accepted

  // Landing to clear
  logic [LAND_DELAY-1:0] land_delay_q;
  logic [GROUPS-1:0] land_groups_q;
  logic [GROUPS-1:0] clear_d;
  logic [GROUPS-1:0] clear_q;
  logic [GROUPS-1:0] acquire_d;
  logic [GROUPS-1:0] acquire_q;
  logic [GROUPS-1:0] acq_done;  // the last pass landed, the group enters TRACK
  logic [GROUPS-1:0] window_sum_q;  // the group is in TRACK and its bank sums each window
  logic [GROUPS-1:0] stale_q;  // C holds no fresh block yet, after a pass clear or its landing
  logic [GROUPS-1:0] settle_done;  // the last settled window, the first pass starts
  logic [GROUPS-1:0] pass_accepted;
  logic [GROUPS-1:0] pass_clear;  // a pass starts or repeats
  logic [GROUPS-1:0] land_clear;
  logic restart_now;  // switch or calibration reset taken on this slot
  logic context_kept;  // no restart since the read point
  logic [GROUPS-1:0] stale_clear_q;  // its clear is waiting for the next window start
  logic [GROUPS-1:0] stale_bound_q;  // its window has started, the estimators are behind

  // Units
  solve_req_t solve_req;
  solve_result_t solve_result;
  /* verilator lint_off UNUSEDSIGNAL */  // done is not held
  solve_result_t solve_hold_q;
  track_req_t track_req;
  track_result_t track_result;
  track_result_t track_hold_q;
  /* verilator lint_on UNUSEDSIGNAL */
  div_req_t track_div_req;
  div_resp_t track_div_resp;

  // Read-point decisions
  mode_e mode;
  logic [GROUPS-1:0] groups_present;
  logic window_current;  // the window's generation and mode are the present ones
  logic run_ok;
  logic [GROUPS-1:0] decide_d;  // the group's window qualified and the plane may act on it
  logic [GROUPS-1:0] pass_full;  // the window completes the group's pass, in any generation
  logic [GROUPS-1:0] pass_lapsed;  // that window's generation is gone, the pass repeats
  logic [GROUPS-1:0] loops_d;
  logic [GROUPS-1:0] solve_d;
  logic [GROUPS-1:0] track_d;
  logic [GROUPS-1:0][4:0] track_shift;
  logic [GROUPS-1:0] track_settled;  // the gain shift has reached TRACK_FLOOR
  logic [LANES-1:0][TRACK_FRAC-1:0] track_frac;
  count_t [GROUPS-1:0] og_count;

  // Write-backs
  lane_idx_t write_lane;
  logic [1:0] write_kind;
  logic write_group;
  logic write_valid;
  logic written_q;  // a write-back was presented for this window

  // Event
  logic [GROUPS-1:0] acquire_ready;
  logic [GROUPS-1:0] acquire_group;
  logic acquire_req;
  logic track_req_event;

  count_t clamps_q;
  estimate_t [LANES-1:0] acq_est_q;

  assign cfg = window_i.cfg;

  assign mode = ctx_status_i.mode;
  assign groups_present = (mode == MODE_DUAL) ? '1 : GROUPS'(1);

  // SCHEDULE COUNTER
  // The count starts at the window's done pulse and runs through the event cycle. A new window
  // ends at least 256 slots later, after the event cycle of this one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      phase_q <= '0;
    end else if (window_i.done) begin
      busy_q  <= 1'b1;
      phase_q <= PHASE_DONE + 1'b1;
    end else if (busy_q) begin
      busy_q  <= phase_q != PHASE_EVENT;
      phase_q <= phase_q + 1'b1;
    end
  end

  // The generation is checked at the read point. Later, write-backs are dropped by the epoch rule of
  // the port, and an event of an old generation is refused by tic_trim.
  assign at_read = busy_q && phase_q == PHASE_READ;
  assign event_cycle = busy_q && phase_q == PHASE_EVENT;
  assign at_event = event_cycle && live_q;
  assign write_index = phase_q - PHASE_WRITE;
  assign writing = busy_q && live_q && phase_q >= PHASE_WRITE &&
                   phase_q < PHASE_WRITE + PHASE_W'(WRITES);

  // READ POINT
  // FREEZE counts as it stood before the read-point edge, so a write that completes on that edge
  // does not reach this window.
  logic freeze_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_before_q <= 1'b0;
    end else begin
      freeze_before_q <= freeze_i;
    end
  end

  assign window_current = window_i.gen == gen_i && window_i.mode == mode;
  assign run_ok = cfg.enable && !freeze_before_q && window_current;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      decide_d[g] = run_ok && groups_present[g] && pass_q[g];
      loops_d[g] = decide_d[g] && og_taken_i[g];
      pass_full[g] = cfg.enable && !freeze_before_q && window_i.mode == mode &&
                     groups_present[g] && pass_q[g] && msd_i.valid[g] && !stale_q[g] &&
                     state_q[mode][g] == CAL_ACQUIRE && pass_state_q[mode][g] == PASS_COLLECT &&
                     msd_i.count[g] >= ELIG_COUNT_W'(1 << cfg.block_log2);
      solve_d[g] = pass_full[g] && window_i.gen == gen_i;
      pass_lapsed[g] = pass_full[g] && window_i.gen != gen_i;
      track_d[g] = loops_d[g] && !stale_q[g] && state_q[mode][g] == CAL_TRACK &&
                   msd_i.count[g] >= ELIG_COUNT_W'(1) << (cfg.window_log2 - 5'd1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q  <= '0;
      loops_q <= '0;
      solve_q <= '0;
      track_q <= '0;
      live_q  <= 1'b0;
      epoch_q <= '0;
      mode_q  <= MODE_SINGLE;
    end else begin
      if (decision_i.decide && busy_q) begin
        pass_q <= decision_i.pass;
      end
      if (window_i.done) begin
        live_q <= 1'b0;
      end else if (at_read) begin
        loops_q <= loops_d;
        solve_q <= solve_d;
        track_q <= track_d;
        live_q  <= window_current;
        epoch_q <= epoch_i;
        mode_q  <= mode;
      end
    end
  end

  // UNIT REQUESTS
  always_comb begin
    solve_req            = '0;
    solve_req.start      = at_read && solve_d != '0;
    solve_req.groups     = solve_d;
    solve_req.mode       = mode;
    solve_req.recursive  = cfg.recursive;
    solve_req.block_log2 = cfg.block_log2;
    solve_req.sigma2     = cfg.sigma2;
    solve_req.est_ref    = cfg.est_ref;
    solve_req.code       = trim_status_i.code;
    solve_req.step       = trim_status_i.step;

    track_req            = '0;
    track_req.start      = at_read && track_d != '0;
    track_req.groups     = track_d;
    track_req.mode       = mode;
    track_req.weight     = cfg.weight[mode];
    track_req.filter     = cfg.filter[mode];
    track_req.shift      = track_shift;
    track_req.frac       = track_frac;

    for (int l = 0; l < LANES; l++) begin
      solve_req.skew[l] = ctx_status_i.work_set[l].skew;
      track_req.skew[l] = ctx_status_i.work_set[l].skew;
    end
  end

  tic_loop_gains u_gains (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_point_i   (at_read),
      .mode_i         (mode),
      .cfg_i          (cfg),
      .loops_i        (loops_d),
      .track_i        (track_d),
      .track_start_i  (acq_done),
      .cal_take_i     (ctx_link_i.cal_take),
      .write_valid_i  (loop_write_o.valid),
      .write_field_i  (loop_write_o.field),
      .write_lane_i   (write_lane),
      .write_mode_i   (mode_q),
      .offset_frac_i  (og_result_i.offset_frac),
      .gain_frac_i    (og_result_i.gain_frac),
      .gain_kept_i    (og_result_i.gain_kept),
      .track_frac_i   (track_hold_q.frac),
      .og_run_o       (og_run_o),
      .track_shift_o  (track_shift),
      .track_settled_o(track_settled),
      .track_frac_o   (track_frac),
      .og_count_o     (og_count)
  );

  tic_solve u_solve (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (solve_req),
      .msd_i      (msd_i),
      .result_o   (solve_result),
      .track_div_i(track_div_req),
      .track_div_o(track_div_resp)
  );

  tic_track u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_point_i(at_read),
      .gen_i       (gen_i),
      .req_i       (track_req),
      .msd_i       (msd_i.msd),
      .power_i     (power_i),
      .result_o    (track_result),
      .div_o       (track_div_req),
      .div_i       (track_div_resp)
  );

  // The results are held from their done pulse until the schedule uses them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_hold_q <= '0;
      track_hold_q <= '0;
    end else begin
      if (at_read) begin
        solve_hold_q.valid <= '0;
        track_hold_q.valid <= '0;
      end
      if (solve_result.done) begin
        solve_hold_q <= solve_result;
      end
      if (track_result.done) begin
        track_hold_q <= track_result;
      end
    end
  end

  // WRITE-BACKS
  // Offsets of every lane, then gains, then skews, one per cycle, each stored at the next edge.
  assign write_kind  = (write_index < PHASE_W'(LANES)) ? 2'd0 :
                       (write_index < PHASE_W'(2 * LANES)) ? 2'd1 : 2'd2;
  assign write_lane = lane_idx_t'(write_index);
  assign write_group = lane_group(mode_q, int'(write_lane));

  always_comb begin
    unique case (write_kind)
      2'd0, 2'd1: write_valid = og_result_i.valid[write_lane] && loops_q[write_group];
      default:    write_valid = track_q[write_group] && track_hold_q.valid[write_group];
    endcase
  end

  always_comb begin
    loop_write_o       = '0;
    loop_write_o.valid = writing && write_valid;
    loop_write_o.lane  = write_lane;
    loop_write_o.epoch = epoch_q;
    unique case (write_kind)
      2'd0: begin
        loop_write_o.field = FIELD_OFFSET;
        loop_write_o.data  = 16'($signed(og_result_i.offset[write_lane]));
      end
      2'd1: begin
        loop_write_o.field = FIELD_GAIN;
        loop_write_o.data  = og_result_i.gain[write_lane];
      end
      default: begin
        loop_write_o.field = FIELD_SKEW;
        loop_write_o.data  = track_hold_q.skew[write_lane];
      end
    endcase
  end

  // EVENT REQUESTS
  // One automatic event per window: an acquisition pass of group 0 before group 1, else the
  // tracking check of every group whose tracker ran.
  always_comb begin
    acquire_ready = solve_q & solve_hold_q.valid;
    acquire_group = '0;
    if (acquire_ready[0]) begin
      acquire_group[0] = 1'b1;
    end else if (acquire_ready[GROUPS-1]) begin
      acquire_group[GROUPS-1] = 1'b1;
    end
  end

  assign acquire_req = at_event && acquire_group != '0;
  assign track_req_event = at_event && !acquire_req && track_q != '0;

  always_comb begin
    auto_event_o               = '0;
    auto_event_o.acquire       = acquire_req;
    auto_event_o.track         = track_req_event;
    auto_event_o.groups        = acquire_req ? acquire_group : track_q;
    auto_event_o.code          = solve_hold_q.code;
    auto_event_o.base          = solve_hold_q.base;
    auto_event_o.gen           = window_i.gen;
    auto_event_o.enable        = cfg.enable;
    auto_event_o.est_ref       = cfg.est_ref;
    auto_event_o.threshold     = cfg.trim_threshold;
    auto_event_o.learn         = at_read && track_d != '0;
    auto_event_o.learn_groups  = track_d;
    auto_event_o.learn_settled = track_settled;
    auto_event_o.learn_period  = cfg.learn_period;
    auto_event_o.learn_shift   = cfg.learn_shift;
  end

  // The commit follows a presented write-back, stored or dropped. A late run with no window waiting
  // presents none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else if (at_read) begin
      written_q <= 1'b0;
    end else if (loop_write_o.valid) begin
      written_q <= 1'b1;
    end
  end

  assign loop_commit_o = at_event && written_q;

  // LANDING TO CLEAR
  // C restarts with the first window whose first slot is not before the landing slot. tic_msd
  // binds a clear seen in the cycle before edge S + 16 to window S. Only acquisition landings clear
  // it. A tracking landing moves one code with its compensation on the same frame, so C stays
  // valid up to the step error and the tracker keeps its update rate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_delay_q  <= '0;
      land_groups_q <= '0;
    end else begin
      land_delay_q <= {land_delay_q[LAND_DELAY-2:0], auto_status_i.landed_acquire};
      if (auto_status_i.landed_acquire) begin
        land_groups_q <= auto_status_i.landed_groups;
      end
    end
  end

  // CALIBRATION STATES
  // ACQ_PASSES is kept from the accepted event, because in the large build the next window's
  // registers replace cfg before the landing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_limit_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (pass_accepted[g]) begin
          pass_limit_q[g] <= cfg.acq_passes;
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      acq_done[g] = auto_status_i.landed && auto_status_i.landed_acquire &&
                    auto_status_i.landed_groups[g] && state_q[mode][g] == CAL_ACQUIRE &&
                    pass_state_q[mode][g] == PASS_WAIT &&
                    passes_q[mode][g] + 1'b1 >= pass_limit_q[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= {(MODES * GROUPS) {CAL_SETTLE}};
      pass_state_q <= {(MODES * GROUPS) {PASS_COLLECT}};
      passes_q     <= '0;
      settled_q    <= '0;
      clear_q      <= '0;
    end else begin
      clear_q <= clear_d;

      // Read point
      if (at_read) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (loops_d[g] && state_q[mode][g] == CAL_SETTLE) begin
            if (settle_done[g]) begin
              state_q[mode][g]      <= CAL_ACQUIRE;
              pass_state_q[mode][g] <= PASS_COLLECT;
              passes_q[mode][g]     <= '0;
            end
            if (settled_q[mode][g] != '1) begin
              settled_q[mode][g] <= settled_q[mode][g] + 1'b1;
            end
          end
        end
      end

      // Acquisition event accepted
      for (int g = 0; g < GROUPS; g++) begin
        if (pass_accepted[g]) begin
          pass_state_q[mode_q][g] <= PASS_WAIT;
        end
      end

      // Landing of a pass
      if (auto_status_i.landed && auto_status_i.landed_acquire) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (auto_status_i.landed_groups[g] && state_q[mode][g] == CAL_ACQUIRE &&
              pass_state_q[mode][g] == PASS_WAIT) begin
            pass_state_q[mode][g] <= PASS_COLLECT;
            passes_q[mode][g]     <= passes_q[mode][g] + 1'b1;
            if (acq_done[g]) begin
              state_q[mode][g] <= CAL_TRACK;
            end
          end
        end
      end

      // A switch makes a pass that waits for its landing repeat, in the mode it leaves.
      if (ctx_link_i.switch_take) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (pass_state_q[mode][g] == PASS_WAIT) begin
            pass_state_q[mode][g] <= PASS_COLLECT;
          end
        end
      end

      // A calibration reset starts the running mode over.
      if (ctx_link_i.cal_take) begin
        for (int g = 0; g < GROUPS; g++) begin
          state_q[mode][g]      <= CAL_SETTLE;
          pass_state_q[mode][g] <= PASS_COLLECT;
          passes_q[mode][g]     <= '0;
          settled_q[mode][g]    <= '0;
        end
      end
    end
  end

  // PASS CLEARS
  // C of a group is cleared at the next window start when a pass starts, when a pass is repeated
  // and when tracking starts. The acquire level changes only together with a clear. tic_msd runs an
  // acquiring group's bank in block mode unless the window's RECURSIVE is set.
  // A restart after the read point hands the estimators to another context, which the restart
  // itself clears, so the pass is not repeated on them. A skew load or a reference change leaves the
  // context in place, and the pass whose event it refuses is repeated with a clear. When either
  // comes between the last slot and the read point of the window that completes a pass, the block
  // predates the corrected output, so that pass is repeated at the read point instead of solved.
  logic restart_seen_q;

  assign restart_now = ctx_link_i.switch_take || ctx_link_i.cal_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_seen_q <= 1'b0;
    end else if (at_read) begin
      restart_seen_q <= restart_now;
    end else if (restart_now) begin
      restart_seen_q <= 1'b1;
    end
  end

  assign context_kept = !restart_now && !restart_seen_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      settle_done[g] = loops_d[g] && state_q[mode][g] == CAL_SETTLE &&
                       settled_q[mode][g] + 1'b1 >= cfg.acq_settled;
      pass_accepted[g] = acquire_req && acquire_group[g] && auto_status_i.accepted;
      pass_clear[g] = (at_read && (settle_done[g] || pass_lapsed[g]) && !restart_now) ||
                      (event_cycle && solve_q[g] && !pass_accepted[g] && context_kept);
      land_clear[g] = land_delay_q[LAND_DELAY-1] && land_groups_q[g];
    end
  end

  always_comb begin
    clear_d   = pass_clear | land_clear;
    acquire_d = acquire_q;
    for (int g = 0; g < GROUPS; g++) begin
      if (land_clear[g]) begin
        acquire_d[g] = state_q[mode][g] == CAL_ACQUIRE;
      end else if (pass_clear[g]) begin
        acquire_d[g] = 1'b1;
      end
    end
    // A restart clears C anyway, so the new mode's level applies at once.
    if (ctx_link_i.switch_take) begin
      for (int g = 0; g < GROUPS; g++) begin
        acquire_d[g] = state_q[ctx_link_i.switch_mode][g] == CAL_ACQUIRE;
      end
    end
    if (ctx_link_i.cal_take) begin
      acquire_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_q <= '0;
    end else begin
      acquire_q <= acquire_d;
    end
  end

  // A window decided between an acquisition landing or a pass start and the clear that follows it
  // holds an old block, so neither the solver nor the tracker may use it. The clear binds to a
  // window start at the tap and acts when that slot reaches the estimators, after the decision of
  // the window before, so the windows decided in between have full counts.
  logic window_taken;  // window_i.start as the estimators take the first slot

  tic_est_delay #(
      .WIDTH (1),
      .STAGES(EST_DELAY),
      .RESET (1'b1)
  ) u_start_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(window_i.start),
      .data_o(window_taken)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q       <= '0;
      stale_clear_q <= '0;
      stale_bound_q <= '0;
    end else if (ctx_link_i.switch_take || ctx_link_i.cal_take) begin
      stale_q       <= '0;
      stale_clear_q <= '0;
      stale_bound_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if ((auto_status_i.landed && auto_status_i.landed_acquire &&
             auto_status_i.landed_groups[g]) || pass_clear[g]) begin
          stale_q[g]       <= 1'b1;
          stale_clear_q[g] <= 1'b0;
          stale_bound_q[g] <= 1'b0;
        end else if (clear_q[g] && stale_q[g]) begin
          stale_clear_q[g] <= 1'b1;
        end else if (window_i.start && stale_clear_q[g]) begin
          stale_clear_q[g] <= 1'b0;
          stale_bound_q[g] <= 1'b1;
        end else if (window_taken && stale_bound_q[g]) begin
          stale_q[g]       <= 1'b0;
          stale_bound_q[g] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_sum_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        window_sum_q[g] <= state_q[mode][g] == CAL_TRACK;
      end
    end
  end

  assign msd_ctrl_o.clear   = clear_q;
  assign msd_ctrl_o.acquire = acquire_q;
  assign msd_ctrl_o.track   = window_sum_q;

  // STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamps_q  <= '0;
      acq_est_q <= '0;
    end else if (at_event) begin
      for (int l = 0; l < LANES; l++) begin
        if (acquire_ready[lane_group(mode_q, l)]) begin
          acq_est_q[l] <= solve_hold_q.estimate[l];
        end
      end
      if (solve_q != '0) begin
        clamps_q <= (clamps_q > count_t'('1) - count_t'(solve_hold_q.clamps)) ? '1 :
                    clamps_q + count_t'(solve_hold_q.clamps);
      end
    end
  end

  always_comb begin
    status_o           = '0;
    status_o.state     = state_q[mode];
    status_o.passes    = passes_q[mode];
    status_o.clamps    = clamps_q;
    status_o.acq_est   = acq_est_q;
    status_o.est_range = at_event && (acquire_ready & solve_hold_q.range) != '0;
    status_o.rail      = at_event && (acquire_ready & solve_hold_q.rail) != '0;
    status_o.acq_done  = acq_done != '0;
    status_o.og_count  = og_count;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_CALSEQ_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  logic solve_seen_q;
  logic track_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_seen_q <= 1'b0;
      track_seen_q <= 1'b0;
    end else begin
      if (solve_req.start) solve_seen_q <= 1'b1;
      else if (solve_result.done) solve_seen_q <= 1'b0;
      if (track_req.start) track_seen_q <= 1'b1;
      else if (track_result.done) track_seen_q <= 1'b0;
    end
  end

  // A window never ends while the previous one is still being worked on.
  `TIC_CALSEQ_ASSERT(a_done_after_schedule, window_i.done |-> !busy_q || phase_q > PHASE_EVENT)
  // The solver and the tracker finish before their results are used.
  `TIC_CALSEQ_ASSERT(a_solve_in_time, (busy_q && phase_q == PHASE_EVENT) |-> !solve_seen_q)
  `TIC_CALSEQ_ASSERT(a_track_in_time,
                     (busy_q && phase_q == PHASE_WRITE + PHASE_W'(2 * LANES)) |-> !track_seen_q)
  `TIC_CALSEQ_ASSERT(a_decision_in_window, decision_i.decide |-> busy_q && phase_q == PHASE_DECIDE)
  `TIC_CALSEQ_ASSERT(a_one_event, !(auto_event_o.acquire && auto_event_o.track))
  `TIC_CALSEQ_ASSERT(a_write_known, !$isunknown({loop_write_o.valid, loop_commit_o}))
  `TIC_CALSEQ_ASSERT(a_event_known, !$isunknown({auto_event_o.acquire, auto_event_o.track}))

  // No repeat clear and no change of the acquire level after a restart since the read point. A
  // restart sets the level itself.
  `TIC_CALSEQ_ASSERT(a_repeat_context,
                     event_cycle && !context_kept |-> (clear_d & ~land_clear) == '0)
  `TIC_CALSEQ_ASSERT(
      a_repeat_acquire,
      event_cycle && restart_seen_q && !restart_now |-> ((acquire_d ^ acquire_q) & ~land_clear) == '0)

  // The window's registers hold through its schedule, so every read up to the event is its own.
  `TIC_CALSEQ_ASSERT(a_window_cfg_held, busy_q |-> $stable(cfg))

  // A loop commit follows exactly the windows with a write-back presented, stored or dropped.
  logic [GROUPS-1:0] skew_groups;
  logic [ LANES-1:0] og_presented;
  logic [ LANES-1:0] skew_presented;

  assign skew_groups = track_q & track_hold_q.valid;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      og_presented[l]   = og_result_i.valid[l] && loops_q[lane_group(mode_q, l)];
      skew_presented[l] = skew_groups[lane_group(mode_q, l)];
    end
  end

  `TIC_CALSEQ_ASSERT(a_commit_after_write,
                     loop_commit_o |-> og_presented != '0 || skew_presented != '0)
  `TIC_CALSEQ_ASSERT(a_write_commits,
                     at_event && (og_presented != '0 || skew_presented != '0) |-> loop_commit_o)

  // A window of an old generation that completes a pass is not solved, and the pass repeats with
  // a clear at the next window start.
  for (genvar g = 0; g < GROUPS; g++) begin : g_lapsed_check
    logic lapsed;

    assign lapsed = at_read && !restart_now && cfg.enable && !freeze_before_q &&
                    window_i.gen != gen_i && window_i.mode == mode && groups_present[g] &&
                    pass_q[g] && !stale_q[g] && state_q[mode][g] == CAL_ACQUIRE &&
                    pass_state_q[mode][g] == PASS_COLLECT &&
                    msd_i.count[g] >= ELIG_COUNT_W'(1 << cfg.block_log2);

    `TIC_CALSEQ_ASSERT(a_lapsed_pass, lapsed |-> !solve_d[g] ##1 clear_q[g] && stale_q[g])

    // The pass count at a landing is compared with ACQ_PASSES of the window whose event it is.
    `TIC_CALSEQ_ASSERT(a_pass_limit_of_window,
                       pass_accepted[g] |=> pass_limit_q[g] == $past(cfg.acq_passes))
  end

  `undef TIC_CALSEQ_ASSERT
`endif

endmodule
