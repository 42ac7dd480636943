// Skew trim codes and steps per mode, trim events with their held pairs, strobe and landing.
module tic_trim
  import tic_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  trim_cmd_t                cmd_i,
    output trim_status_t             status_o,
    input  lane_map_t    [MODES-1:0] lane_map_i,
    input  ctx_link_t                ctx_link_i,
    output trim_link_t               trim_link_o,
    output trim_code_t   [LANES-1:0] trim_code_o,
    output logic                     trim_update_o
);

  localparam int unsigned MOVE_W = TRIM_W + 1 + STEP_W + 1;  // code delta times signed step
  localparam int unsigned DIFF_W = MOVE_W + 1;
  localparam int unsigned PREP_STAGES = TRIM_PREP - 1;
  localparam logic signed [DIFF_W-1:0] DIFF_MAX = DIFF_W'(SKEW_MAX);
  localparam logic signed [DIFF_W-1:0] DIFF_MIN = DIFF_W'(SKEW_MIN);

  typedef logic signed [TRIM_W:0] code_delta_t;
  typedef logic signed [STEP_W:0] step_signed_t;
  typedef logic signed [MOVE_W-1:0] move_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // Contexts
  trim_code_t   [      MODES-1:0][LANES-1:0] code_q;
  trim_code_t   [      MODES-1:0][LANES-1:0] code_d;
  trim_step_t   [      MODES-1:0][LANES-1:0] step_q;
  trim_step_t   [      MODES-1:0][LANES-1:0] step_d;

  // Hardware reset strobe
  logic                                      started_q;
  logic                                      boot_q;

  // Event
  logic                                      busy_q;
  logic                                      busy;  // not cancelled by a requested reset
  logic                                      strobed_q;  // codes out, landing scheduled
  logic         [PREP_STAGES-1:0]            prep_q;  // held pairs in flight
  logic         [      LANES-1:0]            mask_q;
  logic         [   SETTLE_W-1:0]            land_count_q;  // slots until the landing
  trim_code_t   [      LANES-1:0]            event_code_q;  // logical order
  trim_code_t   [      LANES-1:0]            event_phys_q;  // physical order
  move_t        [      LANES-1:0]            move_q;
  skew_t        [      LANES-1:0]            base_skew_q;
  skew_t        [      LANES-1:0]            held_skew_q;
  esq_t         [      LANES-1:0]            held_esq_q;
  esq_t         [      LANES-1:0]            held_esq;
  code_delta_t  [      LANES-1:0]            code_delta;
  step_signed_t [      LANES-1:0]            step_signed;
  diff_t        [      LANES-1:0]            moved_skew;
  skew_t        [      LANES-1:0]            clamped_skew;

  // Switch landing
  logic                                      switch_wait_q;
  logic         [   SETTLE_W-1:0]            switch_count_q;
  logic                                      switch_land;

  // Unsettled run after a switch, reset or calibration reset strobe
  logic         [   SETTLE_W-1:0]            unsettled_count_q;
  logic         [   SETTLE_W-1:0]            unsettled_count_d;
  logic         [   SETTLE_W-1:0]            unsettled_load;
  logic                                      unsettled;

  // Physical codes
  trim_code_t   [      LANES-1:0]            code_out_q;
  trim_code_t   [      LANES-1:0]            code_out;
  trim_code_t   [      LANES-1:0]            switch_phys;
  lane_idx_t    [      MODES-1:0][LANES-1:0] inverse;  // logical lane feeding each physical lane
  lane_idx_t    [      MODES-1:0][LANES-1:0] inverse_q;
  trim_code_t   [      LANES-1:0]            phys_other_q;  // mode that is not running

  // Slot decision
  mode_e                                     mode;
  mode_e                                     mode_next;
  mode_e                                     mode_other;
  logic                                      accept_ok;
  logic                                      accept;
  logic                                      ready;
  logic                                      event_strobe;
  logic                                      flagged_strobe;
  logic                                      land_now;
  logic                                      move_refused;

  // SLOT DECISION
  assign mode = ctx_link_i.mode;
  assign mode_next = ctx_link_i.switch_take ? ctx_link_i.switch_mode : mode;

  // A requested calibration reset cancels the event from the slot after the request, and keeps
  // cancelling events accepted until it is taken, so none of them strobes or lands.
  assign busy = busy_q && !ctx_link_i.cal_pending;

  assign accept_ok = cmd_i.freeze && !busy && !ctx_link_i.apply_pending;
  assign accept = cmd_i.move_req && accept_ok;

  assign ready = busy && !strobed_q && prep_q == '0;
  assign event_strobe = ready && ctx_link_i.event_ok && !ctx_link_i.switch_take &&
                        !ctx_link_i.cal_take;
  assign flagged_strobe = boot_q || ctx_link_i.switch_take || ctx_link_i.cal_take;
  assign land_now = busy && strobed_q && land_count_q == '0;

  // A switch drops an event whose strobe has not gone out, including one accepted this cycle.
  assign move_refused = (cmd_i.move_req && !accept_ok) ||
                        (ctx_link_i.switch_take && ((busy && !strobed_q) || accept));

  // HARDWARE RESET STROBE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      boot_q    <= 1'b0;
    end else begin
      started_q <= 1'b1;
      boot_q    <= !started_q;
    end
  end

  // EVENT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      strobed_q    <= 1'b0;
      prep_q       <= '0;
      mask_q       <= '0;
      land_count_q <= '0;
    end else begin
      prep_q <= {prep_q[PREP_STAGES-2:0], 1'b0};
      if (busy_q && strobed_q && land_count_q != '0) begin
        land_count_q <= land_count_q - 1'b1;
      end

      if (ctx_link_i.cal_take) begin
        busy_q       <= 1'b1;
        strobed_q    <= 1'b1;
        prep_q       <= '0;
        mask_q       <= '0;
        land_count_q <= cmd_i.settle;
      end else if (ctx_link_i.switch_take || land_now || ctx_link_i.cal_pending) begin
        busy_q    <= 1'b0;
        strobed_q <= 1'b0;
        prep_q    <= '0;
        mask_q    <= '0;
      end else if (accept) begin
        busy_q <= 1'b1;
        prep_q <= PREP_STAGES'(1);
        for (int l = 0; l < LANES; l++) begin
          mask_q[l] <= cmd_i.stage_code[l] != code_q[mode][l];
        end
      end else if (event_strobe) begin
        strobed_q    <= 1'b1;
        land_count_q <= cmd_i.settle;
      end
    end
  end

  // HELD PAIRS
  // d' = clamp(d - (new - old) * step) and e' = d'^2 / 2, one step per cycle of TRIM_PREP
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      code_delta[l]  = $signed({1'b0, cmd_i.stage_code[l]}) - $signed({1'b0, code_q[mode][l]});
      step_signed[l] = $signed({1'b0, step_q[mode][l]});
      moved_skew[l]  = diff_t'(base_skew_q[l]) - diff_t'(move_q[l]);
      if (moved_skew[l] > DIFF_MAX) begin
        clamped_skew[l] = SKEW_MAX;
      end else if (moved_skew[l] < DIFF_MIN) begin
        clamped_skew[l] = SKEW_MIN;
      end else begin
        clamped_skew[l] = skew_t'(moved_skew[l]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int l = 0; l < LANES; l++) begin
        event_code_q[l] <= cmd_i.stage_code[l];
        base_skew_q[l]  <= ctx_link_i.work_skew[l];
        move_q[l]       <= code_delta[l] * step_signed[l];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_q[0]) begin
      for (int l = 0; l < LANES; l++) begin
        held_skew_q[l]  <= clamped_skew[l];
        event_phys_q[l] <= event_code_q[inverse_q[mode][l]];
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : gen_held_esq
    tic_esq u_esq (
        .clk_i (clk_i),
        .skew_i(held_skew_q[l]),
        .esq_o (held_esq[l])
    );
  end

  always_ff @(posedge clk_i) begin
    if (prep_q[PREP_STAGES-1]) begin
      held_esq_q <= held_esq;
    end
  end

  // CONTEXTS
  always_comb begin
    code_d = code_q;
    step_d = step_q;

    if (event_strobe) begin
      code_d[mode] = event_code_q;
    end

    if (cmd_i.step_we) begin
      step_d[mode][cmd_i.step_lane] = cmd_i.step_data;
    end

    // A step write that completes at edge k takes effect at edge k, before the decision of slot k,
    // so a calibration reset on slot k overrides it.
    if (ctx_link_i.cal_take) begin
      for (int l = 0; l < LANES; l++) begin
        code_d[mode_next][l] = TRIM_RESET;
        step_d[mode_next][l] = STEP_RESET;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= {(MODES * LANES) {TRIM_RESET}};
      step_q <= {(MODES * LANES) {STEP_RESET}};
    end else begin
      code_q <= code_d;
      step_q <= step_d;
    end
  end

  // INVERSE LANE MAPS
  // The mode that is not running has fixed codes, so its physical codes are kept ready for a
  // switch. A switch back needs them one slot after the switch slot at the earliest, which the
  // single register stage meets. The running mode's physical codes are the output register.
  always_comb begin
    for (int m = 0; m < MODES; m++) begin
      for (int p = 0; p < LANES; p++) begin
        inverse[m][p] = '0;
        for (int l = 0; l < LANES; l++) begin
          if (lane_map_i[m][l] == lane_idx_t'(p)) begin
            inverse[m][p] = inverse[m][p] | lane_idx_t'(l);
          end
        end
      end
    end
  end

  assign mode_other = mode_e'(!mode);

  always_ff @(posedge clk_i) begin
    inverse_q <= inverse;
    for (int p = 0; p < LANES; p++) begin
      phys_other_q[p] <= code_q[mode_other][inverse_q[mode_other][p]];
    end
  end

  // STROBE
  assign switch_phys = ctx_link_i.switch_mode == mode ? code_out_q : phys_other_q;

  always_comb begin
    if (ctx_link_i.cal_take) begin
      code_out = {LANES{TRIM_RESET}};
    end else if (ctx_link_i.switch_take) begin
      code_out = switch_phys;
    end else if (event_strobe) begin
      code_out = event_phys_q;
    end else begin
      code_out = code_out_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_out_q <= {LANES{TRIM_RESET}};
    end else begin
      code_out_q <= code_out;
    end
  end

  // The strobe slot is decided in the cycle the slot spends in ingest stage 1, and the converter
  // must see the strobe in that same cycle, so the port is a mux of registers steered by the take
  // signals rather than a register.
  assign trim_code_o   = code_out;
  assign trim_update_o = flagged_strobe || event_strobe;

  // SWITCH LANDING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_wait_q  <= 1'b0;
      switch_count_q <= '0;
    end else if (ctx_link_i.switch_take) begin
      switch_wait_q  <= 1'b1;
      switch_count_q <= cmd_i.settle;
    end else if (switch_wait_q) begin
      switch_wait_q  <= switch_count_q != '0;
      switch_count_q <= switch_count_q - 1'b1;
    end
  end

  assign switch_land = switch_wait_q && switch_count_q == '0;

  // UNSETTLED RUN
  assign unsettled_load = cmd_i.settle + 1'b1;
  assign unsettled = flagged_strobe || unsettled_count_q != '0;

  always_comb begin
    unsettled_count_d = unsettled_count_q == '0 ? '0 : unsettled_count_q - 1'b1;
    if (flagged_strobe && unsettled_load > unsettled_count_d) begin
      unsettled_count_d = unsettled_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsettled_count_q <= '0;
    end else begin
      unsettled_count_q <= unsettled_count_d;
    end
  end

  // LINK AND STATUS
  always_comb begin
    trim_link_o.land_now = land_now;
    trim_link_o.land_mask = strobed_q ? mask_q : '0;
    trim_link_o.land_skew = held_skew_q;
    trim_link_o.land_esq = held_esq_q;
    trim_link_o.unsettled = unsettled;
    trim_link_o.event_busy = busy;
    trim_link_o.switch_land = switch_land;
  end

  always_comb begin
    status_o.code          = code_q[mode];
    status_o.step          = step_q[mode];
    status_o.event_pending = busy;
    status_o.move_refused  = move_refused;
    status_o.rail          = 1'b0;  // automatic events only
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [31:0] slot_count_q;
  logic [31:0] land_slot_q;
  logic [31:0] switch_land_slot_q;
  logic        update_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
      land_slot_q <= '0;
      switch_land_slot_q <= '1;
      update_past_q <= 1'b0;
    end else begin
      slot_count_q  <= slot_count_q + 1'b1;
      update_past_q <= trim_update_o;
      if (event_strobe || ctx_link_i.cal_take) begin
        land_slot_q <= slot_count_q + 32'(cmd_i.settle) + 1'b1;
      end
      if (ctx_link_i.switch_take) begin
        switch_land_slot_q <= slot_count_q + 32'(cmd_i.settle) + 1'b1;
      end
    end
  end

  a_landing_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !land_now || slot_count_q == land_slot_q);

  a_switch_land_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    switch_land == (slot_count_q == switch_land_slot_q));

  a_pending_reset_cancels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctx_link_i.cal_pending && !ctx_link_i.cal_take |=> !busy_q);

  // Strobes on consecutive slots are legal only when the second is a switch or calibration reset.
  a_update_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(update_past_q && trim_update_o) || ctx_link_i.switch_take || ctx_link_i.cal_take);

  a_codes_change_on_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) code_out == code_out_q || trim_update_o);

  a_settle_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_i.settle >= SETTLE_MIN && cmd_i.settle <= SETTLE_MAX);

  // X checks have no meaning in a two-state proof.
`ifndef FORMAL
  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {trim_update_o, trim_code_o, land_now, unsettled, busy, move_refused, switch_land}
  ));
`endif
`endif

endmodule
