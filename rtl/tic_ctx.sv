// Working sets per mode, staging set, commit banks and the apply, switch and reset sequencer.
module tic_ctx
  import tic_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    slot_valid_i,
    input  logic                    slot_sync_i,
    output frame_ctrl_t             slot_ctrl_o,
    output coef_set_t   [BANKS-1:0] bank_o,
    input  ctx_cmd_t                cmd_i,
    output ctx_status_t             status_o,
    input  trim_link_t              trim_link_i,
    output ctx_link_t               ctx_link_o,
    input  loop_write_t             loop_write_i,
    input  logic                    loop_commit_i,
    output epoch_t                  epoch_o
);

  localparam logic [2:0] FREE_ALL = 3'(BANKS - 1);
  localparam logic [2:0] FREE_EVENT = 3'd2;

  // Pending apply
  logic                    apply_pending_q;
  logic                    apply_sync_q;
  logic                    apply_offset_q;
  logic                    apply_gain_q;
  logic                    apply_skew_q;

  // Pending mode switch
  logic                    switch_pending_q;
  logic                    switch_sync_q;
  mode_e                   switch_mode_q;

  logic                    cal_pending_q;
  logic                    loop_pending_q;

  mode_e                   mode_q;
  mode_e                   mode_next;
  coef_set_t   [MODES-1:0] work_q;
  coef_set_t   [MODES-1:0] work_d;
  coef_set_t               stage_q;
  coef_set_t               stage_d;
  coef_set_t   [BANKS-1:0] bank_q;
  frame_ctrl_t             slot_ctrl_q;
  frame_ctrl_t             slot_ctrl_d;
  epoch_t                  epoch_q;
  logic                    busy_seen_q;  // event_busy of the previous slot

  // Ring
  bank_t                   cur;
  bank_t                   free_bank;
  logic        [      2:0] free_count;
  logic                    sync_gap_ok;

  // Slot decision
  logic                    sync_armed;
  logic                    defer_armed;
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

  // Requests
  logic                    apply_refused;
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
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .commit_i     (commit),
      .sync_commit_i(sync_take),
      .cur_o        (cur),
      .bank_o       (free_bank),
      .free_o       (free_count),
      .sync_gap_ok_o(sync_gap_ok)
  );

  // SLOT DECISION
  assign sync_armed = (apply_pending_q && apply_sync_q) || (switch_pending_q && switch_sync_q);
  assign defer_armed = (apply_pending_q && !apply_sync_q) ||
                       (switch_pending_q && !switch_sync_q) || loop_pending_q;

  assign sync_take = slot_sync_i && sync_armed && sync_gap_ok;
  assign sync_held = slot_sync_i && sync_armed && !sync_gap_ok;
  assign defer_take = defer_armed && free_count == FREE_ALL && !trim_link_i.event_busy &&
                      !trim_link_i.land_now && !sync_take && !cal_pending_q;

  assign switch_take = switch_pending_q && (switch_sync_q ? sync_take : defer_take);
  assign apply_take = apply_pending_q && (apply_sync_q ? sync_take : defer_take);
  assign land_take = trim_link_i.land_now && !switch_take && !cal_pending_q;
  assign cal_take = cal_pending_q && free_count >= FREE_EVENT && !sync_take;
  assign commit = sync_take || defer_take || land_take;

  assign mode_next = switch_take ? switch_mode_q : mode_q;
  assign set_change = switch_take || apply_take || land_take || cal_take;

  // A switch folds the held pairs of an event whose strobe has gone out into the outgoing mode.
  assign fold = switch_take && !cal_pending_q;

  // REQUESTS
  // Refusals are judged against the state before this slot's decision.
  assign apply_refused = cmd_i.apply_req && (apply_pending_q ||
                         (cmd_i.apply_skew && (!cmd_i.freeze || trim_link_i.event_busy)));
  assign apply_accept = cmd_i.apply_req && !apply_refused;
  assign switch_refused = cmd_i.switch_req &&
                          (switch_pending_q || !cmd_i.map_ok[cmd_i.switch_mode]);
  assign switch_accept = cmd_i.switch_req && !switch_refused;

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
      if (apply_accept) begin
        apply_pending_q <= 1'b1;
        apply_sync_q    <= cmd_i.apply_at_sync;
        apply_offset_q  <= cmd_i.apply_offset;
        apply_gain_q    <= cmd_i.apply_gain;
        apply_skew_q    <= cmd_i.apply_skew;
      end else if (apply_take) begin
        apply_pending_q <= 1'b0;
      end

      if (switch_accept) begin
        switch_pending_q <= 1'b1;
        switch_sync_q    <= cmd_i.switch_at_sync;
        switch_mode_q    <= cmd_i.switch_mode;
      end else if (switch_take) begin
        switch_pending_q <= 1'b0;
      end

      cal_pending_q  <= cmd_i.cal_reset_req || (cal_pending_q && !cal_take);
      loop_pending_q <= loop_commit_i || (loop_pending_q && !defer_take);
    end
  end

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
        default: ;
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
  always_comb begin
    work_d = work_q;

    // Calibration reset
    if (cal_take) begin
      work_d[mode_next] = '0;
    end

    // Staging fields
    if (apply_take) begin
      for (int l = 0; l < LANES; l++) begin
        if (apply_offset_q) begin
          work_d[mode_next][l].offset = stage_d[l].offset;
        end
        if (apply_gain_q) begin
          work_d[mode_next][l].gain = stage_d[l].gain;
        end
        if (apply_skew_q) begin
          work_d[mode_next][l].skew = stage_d[l].skew;
          work_d[mode_next][l].esq  = stage_d[l].esq;
        end
      end
    end

    // Trim landing, or a cancelled event folded into the outgoing mode. Both write the mode that
    // ran before this slot, because a landing is never taken on a switch slot.
    if (land_take || fold) begin
      for (int l = 0; l < LANES; l++) begin
        if (trim_link_i.land_mask[l]) begin
          work_d[mode_q][l].skew = trim_link_i.land_skew[l];
          work_d[mode_q][l].esq  = trim_link_i.land_esq[l];
        end
      end
    end

    // Loop write-back
    if (loop_store) begin
      unique case (loop_field_q)
        FIELD_OFFSET: work_d[mode_q][loop_lane_q].offset = offset_t'(loop_data_q);
        FIELD_GAIN: work_d[mode_q][loop_lane_q].gain = gain_t'(loop_data_q);
        FIELD_SKEW: begin
          work_d[mode_q][loop_lane_q].skew = skew_t'(loop_data_q);
          work_d[mode_q][loop_lane_q].esq  = loop_esq;
        end
        default: ;
      endcase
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

  // COMMIT BANKS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (commit) begin
      bank_q[free_bank] <= work_d[mode_next];
    end
  end

  assign bank_o = bank_q;

  // SLOT CONTROL
  always_comb begin
    slot_ctrl_d.unsettled = trim_link_i.unsettled;
    slot_ctrl_d.mode      = mode_next;
    slot_ctrl_d.bank      = commit ? free_bank : cur;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ctrl_q <= '{unsettled: 1'b0, mode: MODE_SINGLE, bank: '0};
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

  // STATUS AND LINK
  always_comb begin
    status_o.mode           = mode_q;
    status_o.apply_pending  = apply_pending_q;
    status_o.switch_pending = switch_pending_q;
    status_o.sync_held      = sync_held;
    status_o.apply_refused  = apply_refused;
    status_o.switch_refused = switch_refused;
    status_o.switch_done    = trim_link_i.switch_land;
    status_o.bank           = cur;
    status_o.free_banks     = free_count;
    status_o.stage_set      = stage_q;
    status_o.work_set       = work_q[mode_q];
  end

  always_comb begin
    ctx_link_o.event_ok      = free_count >= FREE_EVENT;
    ctx_link_o.switch_take   = switch_take;
    ctx_link_o.switch_mode   = switch_mode_q;
    ctx_link_o.cal_take      = cal_take;
    ctx_link_o.apply_pending = apply_pending_q;
    ctx_link_o.cal_pending   = cal_pending_q;
    ctx_link_o.mode          = mode_q;
    for (int l = 0; l < LANES; l++) begin
      ctx_link_o.work_skew[l] = work_q[mode_q][l].skew;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic      [     15:0] stage_data_past_q;
  coef_set_t [BANKS-1:0] bank_past_q;
  bank_t                 cur_past_q;
  logic                  commit_past_q;
  logic      [BANKS-1:0] bank_written;

  always_ff @(posedge clk_i) begin
    stage_data_past_q <= cmd_i.stage_data;
    bank_past_q   <= bank_q;
    cur_past_q    <= cur;
    commit_past_q <= commit && rst_ni;
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_written[b] = bank_q[b] != bank_past_q[b];
    end
  end

  a_one_bank_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(bank_written) <= 1);

  a_write_needs_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_past_q || bank_written == '0);

  a_cur_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bank_written[cur_past_q]);

  a_stage_data_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !cmd_i.stage_we || cmd_i.stage_data == stage_data_past_q);

  a_busy_blocks_defer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(trim_link_i.event_busy && defer_take));

  a_landing_finds_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !land_take || free_count != '0);

  a_sync_finds_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sync_take || free_count != '0);

  a_land_has_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !trim_link_i.land_now || trim_link_i.event_busy);

  a_reset_not_on_sync :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cal_take && sync_take));

  a_reset_not_on_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cal_take && commit));

  a_pending_reset_idles_trim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !cal_pending_q || !(trim_link_i.event_busy || trim_link_i.land_now));

  a_loop_field :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !loop_write_i.valid || loop_write_i.field != FIELD_ESQ);

  // X checks have no meaning in a two-state proof.
`ifndef FORMAL
  a_slot_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {slot_valid_i, slot_sync_i, slot_ctrl_o, epoch_o}
  ));

  a_command_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        cmd_i.stage_we,
        cmd_i.apply_req,
        cmd_i.switch_req,
        cmd_i.cal_reset_req,
        loop_write_i.valid,
        loop_commit_i
      }
  ));
`endif
`endif

endmodule
