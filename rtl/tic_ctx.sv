// Working sets per mode, staging set, commit banks and the apply, switch and reset sequencer.
module tic_ctx
  import tic_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    slot_valid_i,
    input  logic                    slot_sync_i,
    input  logic                    frame_sync_i,   // sync of the slot taken at the next edge
    output frame_ctrl_t             slot_ctrl_o,
    output coef_set_t   [BANKS-1:0] bank_o,
    input  ctx_cmd_t                cmd_i,
    output ctx_status_t             status_o,
    input  trim_link_t              trim_link_i,
    input  trim_link_t              trim_next_i,    // trim link of the next slot
    output ctx_link_t               ctx_link_o,
    output ctx_link_t               ctx_next_o,     // link of the next slot
    input  loop_write_t             loop_write_i,
    input  logic                    loop_commit_i,
    output epoch_t                  epoch_o,
    output gen_t                    gen_o,
    output gen_t                    gen_next_o      // generation after this slot
);

  localparam logic [2:0] FREE_ALL = 3'(BANKS - 1);
  localparam logic [2:0] FREE_EVENT = 3'd2;

  // Running mode copies
  localparam int unsigned MODE_COPIES = 4;
  localparam int unsigned COPY_STATUS = 0;  // register block and sequencer
  localparam int unsigned COPY_WORK = 1;  // working set to the calibration plane
  localparam int unsigned COPY_LINK = 2;  // trim unit
  localparam int unsigned COPY_SKEW = 3;  // working skews to the trim unit

  // Pending apply
  logic                    apply_pending_q;
  logic                    apply_pending_d;
  logic                    apply_sync_q;
  logic                    apply_sync_d;
  logic                    apply_offset_q;
  logic                    apply_gain_q;
  logic                    apply_skew_q;

  // Pending mode switch
  logic                    switch_pending_q;
  logic                    switch_pending_d;
  logic                    switch_sync_q;
  logic                    switch_sync_d;
  mode_e                   switch_mode_q;
  mode_e                   switch_mode_d;

  logic                    cal_pending_q;
  logic                    cal_pending_d;
  logic                    loop_pending_q;
  logic                    loop_pending_d;

  mode_e                   mode_q;
  mode_e                   mode_next;
  coef_set_t   [MODES-1:0] work_q;
  coef_set_t   [MODES-1:0] work_d;
  coef_set_t               stage_q;
  coef_set_t               stage_d;
  coef_set_t   [BANKS-1:0] bank_q;
  logic                    bank_we_q;  // bank write one cycle after the commit
  bank_t                   bank_sel_q;
  frame_ctrl_t             slot_ctrl_q;
  frame_ctrl_t             slot_ctrl_d;
  epoch_t                  epoch_q;
  logic                    busy_seen_q;  // event_busy of the previous slot
  gen_t                    gen_q;
  gen_t                    gen_d;
  logic                    ref_change_q;

  // Ring
  bank_t                   cur;
  bank_t                   free_bank;
  logic        [      2:0] free_count;
  logic                    sync_gap_ok;
  logic        [      2:0] free_next;
  logic                    sync_gap_ok_next;

  // Decisions of this slot, registered in the cycle before
  logic                    sync_take;
  logic                    sync_held;
  logic                    defer_take;
  logic                    switch_take;
  logic                    apply_take;
  logic                    land_take;
  logic                    cal_take;
  logic                    commit;
  logic                    set_change;
  logic                    fold;

  // Decisions of the next slot
  logic                    sync_armed_next;
  logic                    defer_armed_next;
  logic                    sync_take_next;
  logic                    sync_held_next;
  logic                    defer_take_next;
  logic                    switch_take_next;
  logic                    apply_take_next;
  logic                    land_take_next;
  logic                    cal_take_next;

  // Requests
  logic                    apply_refused;
  logic                    apply_cancel;
  logic                    apply_accept;
  logic                    switch_refused;
  logic                    switch_accept;

  esq_t                    stage_esq;

  // Loop write
  logic                    loop_valid_q;
  lane_idx_t               loop_lane_q;
  coef_field_e             loop_field_q;
  logic        [     15:0] loop_data_q;
  epoch_t                  loop_epoch_q;
  esq_t                    loop_esq;
  logic                    loop_store;

  // COMMIT RING
  tic_ctx_ring u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .commit_i          (commit),
      .sync_commit_i     (sync_take),
      .cur_o             (cur),
      .bank_o            (free_bank),
      .free_o            (free_count),
      .sync_gap_ok_o     (sync_gap_ok),
      .free_next_o       (free_next),
      .sync_gap_ok_next_o(sync_gap_ok_next)
  );

  // REQUESTS
  // Refusals are judged against the state before this slot's decision.
  assign apply_refused = cmd_i.apply_req && (apply_pending_q ||
                         (cmd_i.apply_skew && (!cmd_i.freeze || trim_link_i.event_busy)));
  assign apply_accept = cmd_i.apply_req && !apply_refused;

  // A calibration reset drops an apply still pending on its slot, because its landing must commit
  // the cleared set and a later apply would land on top of it.
  assign apply_cancel = cal_take && apply_pending_q;
  assign switch_refused = cmd_i.switch_req &&
                          (switch_pending_q || !cmd_i.map_ok[cmd_i.switch_mode]);
  assign switch_accept = cmd_i.switch_req && !switch_refused;

  // PENDING REQUESTS AFTER THIS SLOT
  always_comb begin
    apply_pending_d = apply_pending_q;
    apply_sync_d    = apply_sync_q;
    if (apply_accept) begin
      apply_pending_d = 1'b1;
      apply_sync_d    = cmd_i.apply_at_sync;
    end else if (apply_take || apply_cancel) begin
      apply_pending_d = 1'b0;
    end

    switch_pending_d = switch_pending_q;
    switch_sync_d    = switch_sync_q;
    switch_mode_d    = switch_mode_q;
    if (switch_accept) begin
      switch_pending_d = 1'b1;
      switch_sync_d    = cmd_i.switch_at_sync;
      switch_mode_d    = cmd_i.switch_mode;
    end else if (switch_take) begin
      switch_pending_d = 1'b0;
    end

    cal_pending_d  = cmd_i.cal_reset_req || (cal_pending_q && !cal_take);
    loop_pending_d = loop_commit_i || (loop_pending_q && !defer_take);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_pending_q  <= 1'b0;
      apply_sync_q     <= 1'b0;
      apply_offset_q   <= 1'b0;
      apply_gain_q     <= 1'b0;
      apply_skew_q     <= 1'b0;
      switch_pending_q <= 1'b0;
      switch_sync_q    <= 1'b0;
      switch_mode_q    <= MODE_SINGLE;
      cal_pending_q    <= 1'b0;
      loop_pending_q   <= 1'b0;
    end else begin
      apply_pending_q  <= apply_pending_d;
      apply_sync_q     <= apply_sync_d;
      switch_pending_q <= switch_pending_d;
      switch_sync_q    <= switch_sync_d;
      switch_mode_q    <= switch_mode_d;
      cal_pending_q    <= cal_pending_d;
      loop_pending_q   <= loop_pending_d;
      if (apply_accept) begin
        apply_offset_q <= cmd_i.apply_offset;
        apply_gain_q   <= cmd_i.apply_gain;
        apply_skew_q   <= cmd_i.apply_skew;
      end
    end
  end

  // NEXT SLOT DECISION
  // Slot n + 1 is decided in the cycle before edge n + 1, from the state after slot n and the sync
  // input that edge samples, so the trim port and the decoded enables of slot n + 1 start at flops.
  assign sync_armed_next = (apply_pending_d && apply_sync_d) || (switch_pending_d && switch_sync_d);
  assign defer_armed_next = (apply_pending_d && !apply_sync_d) ||
                            (switch_pending_d && !switch_sync_d) || loop_pending_d;

  assign sync_take_next = frame_sync_i && sync_armed_next && sync_gap_ok_next;
  assign sync_held_next = frame_sync_i && sync_armed_next && !sync_gap_ok_next;
  assign defer_take_next = defer_armed_next && free_next == FREE_ALL && !trim_next_i.event_busy &&
                           !trim_next_i.land_now && !sync_take_next && !cal_pending_d;

  assign switch_take_next = switch_pending_d && (switch_sync_d ? sync_take_next : defer_take_next);
  assign apply_take_next = apply_pending_d && (apply_sync_d ? sync_take_next : defer_take_next);
  assign land_take_next = trim_next_i.land_now && !switch_take_next && !cal_pending_d;
  assign cal_take_next = cal_pending_d && free_next >= FREE_EVENT && !sync_take_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_take   <= 1'b0;
      sync_held   <= 1'b0;
      defer_take  <= 1'b0;
      switch_take <= 1'b0;
      apply_take  <= 1'b0;
      land_take   <= 1'b0;
      cal_take    <= 1'b0;
    end else begin
      sync_take   <= sync_take_next;
      sync_held   <= sync_held_next;
      defer_take  <= defer_take_next;
      switch_take <= switch_take_next;
      apply_take  <= apply_take_next;
      land_take   <= land_take_next;
      cal_take    <= cal_take_next;
    end
  end

  assign commit = sync_take || defer_take || land_take;
  assign mode_next = switch_take ? switch_mode_q : mode_q;
  assign set_change = switch_take || apply_take || land_take || cal_take;

  // A switch folds the held pairs of an event whose strobe has gone out into the outgoing mode,
  // also when a waiting calibration reset has cancelled that event. The landing mask of the trim
  // unit names the channels and is empty when there is nothing to fold.
  assign fold = switch_take;

  // STAGING SET
  // A staging write completing at edge k takes effect at edge k, so an apply on slot k must see it.
  // The register block holds the write data from the cycle before the pulse, so the squarer has
  // e ready in the pulse cycle and the write goes straight into the next staging value.
  tic_esq u_stage_esq (
      .clk_i (clk_i),
      .skew_i(skew_t'(cmd_i.stage_data)),
      .esq_o (stage_esq)
  );

  always_comb begin
    stage_d = stage_q;
    if (cmd_i.stage_we) begin
      unique case (cmd_i.stage_field)
        FIELD_OFFSET: stage_d[cmd_i.stage_lane].offset = offset_t'(cmd_i.stage_data);
        FIELD_GAIN: stage_d[cmd_i.stage_lane].gain = gain_t'(cmd_i.stage_data);
        FIELD_SKEW: begin
          stage_d[cmd_i.stage_lane].skew = skew_t'(cmd_i.stage_data);
          stage_d[cmd_i.stage_lane].esq  = stage_esq;
        end
        // verilator coverage_off
        default: ;  // FIELD_ESQ is neither staged nor written back
        // verilator coverage_on
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  // LOOP WRITE PORT
  // A write-back is stored one cycle after it is presented, together with its e. It is dropped
  // when its epoch is stale by then or the working set changes in that cycle.
  tic_esq u_loop_esq (
      .clk_i (clk_i),
      .skew_i(skew_t'(loop_write_i.data)),
      .esq_o (loop_esq)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid_q <= 1'b0;
    end else begin
      loop_valid_q <= loop_write_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    loop_lane_q  <= loop_write_i.lane;
    loop_field_q <= loop_write_i.field;
    loop_data_q  <= loop_write_i.data;
    loop_epoch_q <= loop_write_i.epoch;
  end

  assign loop_store = loop_valid_q && loop_field_q != FIELD_ESQ && !cmd_i.freeze &&
                      loop_epoch_q == epoch_q && !set_change;

  // WORKING SETS
  // Every lane of every mode has next-state logic of its own, with a plain enable per source, so
  // that the write is not one wide multiplexer indexed by mode and lane. Later sources win: the
  // calibration reset, the staging fields, the trim landing (or a fold), the loop write-back.
  // Landings and folds write the mode that ran before this slot, because a landing is never taken
  // on a switch slot.
  for (genvar m = 0; m < MODES; m++) begin : g_work_mode
    logic reset_mode;
    logic apply_mode;
    logic land_mode;
    logic loop_mode;

    assign reset_mode = cal_take && mode_next == mode_e'(m);
    assign apply_mode = apply_take && mode_next == mode_e'(m);
    assign land_mode  = (land_take || fold) && mode_q == mode_e'(m);
    assign loop_mode  = loop_store && mode_q == mode_e'(m);

    for (genvar l = 0; l < LANES; l++) begin : g_work_lane
      logic  land_lane;
      logic  loop_lane;
      coef_t next;

      assign land_lane = land_mode && trim_link_i.land_mask[l];
      assign loop_lane = loop_mode && loop_lane_q == lane_idx_t'(l);

      always_comb begin
        next = reset_mode ? '0 : work_q[m][l];

        // Staging fields
        if (apply_mode && apply_offset_q) begin
          next.offset = stage_d[l].offset;
        end
        if (apply_mode && apply_gain_q) begin
          next.gain = stage_d[l].gain;
        end
        if (apply_mode && apply_skew_q) begin
          next.skew = stage_d[l].skew;
          next.esq  = stage_d[l].esq;
        end

        // Trim landing or fold
        if (land_lane) begin
          next.skew = trim_link_i.land_skew[l];
          next.esq  = trim_link_i.land_esq[l];
        end

        // Loop write-back, FIELD_ESQ is neither staged nor written back
        if (loop_lane && loop_field_q == FIELD_OFFSET) begin
          next.offset = offset_t'(loop_data_q);
        end
        if (loop_lane && loop_field_q == FIELD_GAIN) begin
          next.gain = gain_t'(loop_data_q);
        end
        if (loop_lane && loop_field_q == FIELD_SKEW) begin
          next.skew = skew_t'(loop_data_q);
          next.esq  = loop_esq;
        end
      end

      assign work_d[m][l] = next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= '0;
      mode_q <= MODE_SINGLE;
    end else begin
      work_q <= work_d;
      mode_q <= mode_next;
    end
  end

  // RUNNING MODE COPIES
  mode_e [MODE_COPIES-1:0] mode_copy_q;
  mode_e                   link_mode_next;
  mode_e                   skew_mode_next;

  // Each consumer of the running mode reads its own copy of mode_q, loaded from mode_next in the
  // same cycle, because the one mode register would steer every lane's working-set select.
  for (genvar c = 0; c < MODE_COPIES; c++) begin : g_mode_copy
    tic_copy_reg #(
        .T    (mode_e),
        .RESET(MODE_SINGLE)
    ) u_copy (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (mode_next),
        .q_o   (mode_copy_q[c])
    );
  end

  assign link_mode_next = switch_take ? switch_mode_q : mode_copy_q[COPY_LINK];
  assign skew_mode_next = switch_take ? switch_mode_q : mode_copy_q[COPY_SKEW];

  // COMMIT BANKS
  // The committed snapshot of slot n is the running working set after edge n + 1, so the bank is
  // written at edge n + 2 from flops. The first stage that reads it samples slot n's tag at edge
  // n + 4, and a replaced bank is held far longer than the extra cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_we_q  <= 1'b0;
      bank_sel_q <= '0;
    end else begin
      bank_we_q  <= commit;
      bank_sel_q <= free_bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (bank_we_q) begin
      bank_q[bank_sel_q] <= work_q[mode_q];
    end
  end

  assign bank_o = bank_q;

  // GENERATION
  // A switch, a calibration reset, a skew load and a reference change start a new generation, so
  // calibration results computed from earlier slots are dropped.
  assign gen_d = (switch_take || cal_take || (apply_take && apply_skew_q) || ref_change_q) ?
      gen_q + 1'b1 : gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q        <= '0;
      ref_change_q <= 1'b0;
    end else begin
      gen_q        <= gen_d;
      ref_change_q <= cmd_i.ref_change;
    end
  end

  assign gen_o = gen_q;

  // tic_trim judges an automatic request on the state after the slot, so it gets gen_d. Every term
  // of the advance is a flop, which keeps this a short decode in front of the request logic.
  assign gen_next_o = gen_d;

  // SLOT CONTROL
  always_comb begin
    slot_ctrl_d.restart   = switch_take || cal_take;
    slot_ctrl_d.gen       = gen_d;
    slot_ctrl_d.unsettled = trim_link_i.unsettled;
    slot_ctrl_d.mode      = mode_next;
    slot_ctrl_d.bank      = commit ? free_bank : cur;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ctrl_q <= '{restart: 1'b0, gen: '0, unsettled: 1'b0, mode: MODE_SINGLE, bank: '0};
    end else begin
      slot_ctrl_q <= slot_ctrl_d;
    end
  end

  assign slot_ctrl_o = slot_ctrl_q;

  // EPOCH
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= '0;
      busy_seen_q <= 1'b0;
    end else begin
      busy_seen_q <= trim_link_i.event_busy;
      if (set_change || (trim_link_i.event_busy && !busy_seen_q)) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  assign epoch_o = epoch_q;

  // STATUS AND LINKS
  always_comb begin
    status_o.mode           = mode_copy_q[COPY_STATUS];
    status_o.apply_pending  = apply_pending_q;
    status_o.switch_pending = switch_pending_q;
    status_o.sync_held      = sync_held;
    status_o.apply_refused  = apply_refused || apply_cancel;
    status_o.switch_refused = switch_refused;
    status_o.switch_done    = trim_link_i.switch_land;
    status_o.bank           = cur;
    status_o.free_banks     = free_count;
    status_o.stage_set      = stage_q;
    status_o.work_set       = work_q[mode_copy_q[COPY_WORK]];
    status_o.work_sets      = work_q;
  end

  always_comb begin
    ctx_link_o.event_ok      = free_count >= FREE_EVENT;
    ctx_link_o.switch_take   = switch_take;
    ctx_link_o.switch_mode   = switch_mode_q;
    ctx_link_o.cal_take      = cal_take;
    ctx_link_o.apply_pending = apply_pending_q;
    ctx_link_o.cal_pending   = cal_pending_q;
    ctx_link_o.mode          = mode_copy_q[COPY_LINK];
    for (int l = 0; l < LANES; l++) begin
      ctx_link_o.work_skew[l] = work_q[mode_copy_q[COPY_SKEW]][l].skew;
    end
  end

  always_comb begin
    ctx_next_o.event_ok      = free_next >= FREE_EVENT;
    ctx_next_o.switch_take   = switch_take_next;
    ctx_next_o.switch_mode   = switch_mode_d;
    ctx_next_o.cal_take      = cal_take_next;
    ctx_next_o.apply_pending = apply_pending_d;
    ctx_next_o.cal_pending   = cal_pending_d;
    ctx_next_o.mode          = link_mode_next;
    for (int l = 0; l < LANES; l++) begin
      ctx_next_o.work_skew[l] = work_d[skew_mode_next][l].skew;
    end
  end

  // Of the next slot's trim link only the busy and landing flags take part in the decision.
  logic unused_trim_next;
  assign unused_trim_next = ^{
      trim_next_i.land_mask,
      trim_next_i.land_skew,
      trim_next_i.land_esq,
      trim_next_i.unsettled,
      trim_next_i.switch_land
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_CTX_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  // Decisions of this slot as the sequencer defines them, from the state before the slot
  logic sync_armed_now;
  logic defer_armed_now;
  logic sync_take_now;
  logic defer_take_now;
  logic switch_take_now;
  logic apply_take_now;
  logic land_take_now;
  logic cal_take_now;

  assign sync_armed_now = (apply_pending_q && apply_sync_q) || (switch_pending_q && switch_sync_q);
  assign defer_armed_now = (apply_pending_q && !apply_sync_q) ||
                           (switch_pending_q && !switch_sync_q) || loop_pending_q;
  assign sync_take_now = slot_sync_i && sync_armed_now && sync_gap_ok;
  assign defer_take_now = defer_armed_now && free_count == FREE_ALL &&
                          !trim_link_i.event_busy && !trim_link_i.land_now && !sync_take_now &&
                          !cal_pending_q;
  assign switch_take_now = switch_pending_q && (switch_sync_q ? sync_take_now : defer_take_now);
  assign apply_take_now = apply_pending_q && (apply_sync_q ? sync_take_now : defer_take_now);
  assign land_take_now = trim_link_i.land_now && !switch_take_now && !cal_pending_q;
  assign cal_take_now = cal_pending_q && free_count >= FREE_EVENT && !sync_take_now;

  // Commit pipeline and ring history. The tags of the last LATENCY slots are kept, newest first.
  logic      [       15:0] stage_data_past_q;
  coef_set_t [  BANKS-1:0] bank_past_q;
  coef_set_t               snapshot_q;
  coef_set_t               snapshot_past_q;
  logic      [        1:0] commit_past_q;
  bank_t     [        1:0] commit_bank_q;
  bank_t     [LATENCY-1:0] tag_history_q;
  logic      [  BANKS-1:0] bank_written;
  logic                    written_in_use;

  always_ff @(posedge clk_i) begin
    stage_data_past_q <= cmd_i.stage_data;
    bank_past_q       <= bank_q;
    snapshot_q        <= work_d[mode_next];
    snapshot_past_q   <= snapshot_q;
    commit_past_q     <= {commit_past_q[0], commit && rst_ni};
    commit_bank_q     <= {commit_bank_q[0], free_bank};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_history_q <= '0;
    end else begin
      tag_history_q <= {tag_history_q[LATENCY-2:0], slot_ctrl_d.bank};
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_written[b] = bank_q[b] != bank_past_q[b];
    end
  end

  // A bank written at edge t holds the commit of slot t - 2. Slots t - 14 to t - 3 have sampled
  // their coefficients in part before edge t or do so after it, so none of them may carry its tag.
  always_comb begin
    written_in_use = 1'b0;
    for (int i = 2; i < LATENCY - 1; i++) begin
      if (tag_history_q[i] == commit_bank_q[1]) begin
        written_in_use = 1'b1;
      end
    end
  end

  `TIC_CTX_ASSERT(a_one_bank_per_slot, $countones(bank_written) <= 1)

  `TIC_CTX_ASSERT(a_write_needs_commit, commit_past_q[1] || bank_written == '0)

  `TIC_CTX_ASSERT(a_write_committed_bank,
                  !commit_past_q[1] || bank_q == bank_past_q || bank_written[commit_bank_q[1]])

  `TIC_CTX_ASSERT(a_write_snapshot,
                  !commit_past_q[1] || bank_q[commit_bank_q[1]] == snapshot_past_q)

  `TIC_CTX_ASSERT(a_write_not_in_use, !commit_past_q[1] || !written_in_use)

  `TIC_CTX_ASSERT(a_tag_is_committed_bank,
                  !commit_past_q[1] || tag_history_q[1] == commit_bank_q[1])

  `TIC_CTX_ASSERT(a_decision_sync, sync_take == sync_take_now)

  `TIC_CTX_ASSERT(a_decision_defer, defer_take == defer_take_now)

  `TIC_CTX_ASSERT(a_decision_switch, switch_take == switch_take_now)

  `TIC_CTX_ASSERT(a_decision_apply, apply_take == apply_take_now)

  `TIC_CTX_ASSERT(a_decision_land, land_take == land_take_now)

  `TIC_CTX_ASSERT(a_decision_cal, cal_take == cal_take_now)

  `TIC_CTX_ASSERT(a_decision_held, sync_held == (slot_sync_i && sync_armed_now && !sync_gap_ok))

  `TIC_CTX_ASSERT(a_stage_data_early, !cmd_i.stage_we || cmd_i.stage_data == stage_data_past_q)

  `TIC_CTX_ASSERT(a_busy_blocks_defer, !(trim_link_i.event_busy && defer_take))

  `TIC_CTX_ASSERT(a_landing_finds_bank, !land_take || free_count != '0)

  `TIC_CTX_ASSERT(a_sync_finds_bank, !sync_take || free_count != '0)

  `TIC_CTX_ASSERT(a_land_has_pairs, !trim_link_i.land_now || trim_link_i.event_busy)

  // A switch writes every held pair that the trim unit presents into the outgoing context, and no
  // other source overrides it.
  for (genvar l = 0; l < LANES; l++) begin : g_fold_assert
    `TIC_CTX_ASSERT(a_fold_writes_pairs,
                    !(switch_take && trim_link_i.land_mask[l]) ||
                    (work_d[mode_q][l].skew == trim_link_i.land_skew[l] &&
                     work_d[mode_q][l].esq == trim_link_i.land_esq[l]))
  end

  `TIC_CTX_ASSERT(a_reset_not_on_sync, !(cal_take && sync_take))

  `TIC_CTX_ASSERT(a_reset_not_on_commit, !(cal_take && commit))

  `TIC_CTX_ASSERT(a_pending_reset_idles_trim,
                  !cal_pending_q || !(trim_link_i.event_busy || trim_link_i.land_now))

  `TIC_CTX_ASSERT(a_mode_copies, mode_copy_q == {MODE_COPIES{mode_q}})

  `TIC_CTX_ASSERT(a_loop_field, !loop_write_i.valid || loop_write_i.field != FIELD_ESQ)

  // X checks have no meaning in a two-state proof.
`ifndef FORMAL
  `TIC_CTX_ASSERT(a_slot_known, !$isunknown({slot_valid_i, slot_sync_i, frame_sync_i, slot_ctrl_o,
                                             epoch_o}))

  `TIC_CTX_ASSERT(a_command_known, !$isunknown({cmd_i.stage_we, cmd_i.apply_req, cmd_i.switch_req,
                                                cmd_i.cal_reset_req, loop_write_i.valid,
                                                loop_commit_i, trim_next_i.event_busy,
                                                trim_next_i.land_now}))
`endif

  `undef TIC_CTX_ASSERT
`endif

endmodule
