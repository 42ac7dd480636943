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
    input  ctx_link_t                ctx_next_i,     // link of the next slot
    output trim_link_t               trim_link_o,
    output trim_link_t               trim_next_o,    // link of the next slot
    input  gen_t                     gen_next_i,     // generation after this slot
    input  auto_event_t              auto_event_i,
    output auto_status_t             auto_status_o,
    output trim_code_t   [LANES-1:0] trim_code_o,
    output logic                     trim_update_o
);

`ifndef SYNTHESIS
  `define TIC_TRIM_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam int unsigned PREP_W = $clog2(TRIM_PREP + 1);
  localparam logic [PREP_W-1:0] PREP_LOAD = PREP_W'(TRIM_PREP - 1);

  // Contexts
  trim_code_t  [   MODES-1:0][LANES-1:0] code_q;
  trim_code_t  [   MODES-1:0][LANES-1:0] code_d;
  trim_step_t  [   MODES-1:0][LANES-1:0] step_q;
  trim_step_t  [   MODES-1:0][LANES-1:0] step_d;

  // Hardware reset strobe
  logic                                  started_q;
  logic                                  boot_q;

  // Event
  logic                                  busy_q;
  logic                                  busy_d;
  logic                                  busy;  // not cancelled by a requested reset
  logic                                  strobed_q;  // codes out, landing scheduled
  logic                                  strobed_d;
  logic        [  PREP_W-1:0]            prep_count_q;  // cycles until the strobe may be decided
  logic        [  PREP_W-1:0]            prep_count_d;
  logic        [   LANES-1:0]            mask_q;
  logic        [   LANES-1:0]            mask_d;
  logic        [SETTLE_W-1:0]            land_count_q;  // slots until the landing
  logic        [SETTLE_W-1:0]            land_count_d;
  logic                                  auto_q;  // automatic event
  logic                                  cal_event_q;  // the busy event is a calibration reset
  logic                                  cal_event_d;
  logic                                  kept_q;  // pairs of a strobed event a reset cancelled
  logic                                  kept_d;
  logic                                  acquire_q;
  logic        [  GROUPS-1:0]            groups_q;
  lane_idx_t                             event_ref_q;
  trim_code_t  [   LANES-1:0]            event_code_q;  // logical order
  trim_code_t  [   LANES-1:0]            event_phys_q;  // physical order
  logic                                  phys_load_q;
  skew_t       [   LANES-1:0]            held_skew;
  esq_t        [   LANES-1:0]            held_esq;
  logic                                  prep_done;
  logic                                  prep_load;
  logic                                  prep_start;

  // Operands of an accepted event
  trim_code_t  [   LANES-1:0]            accept_code;
  event_base_t [   LANES-1:0]            accept_base;
  trim_delta_t [   LANES-1:0]            accept_delta;
  logic        [   LANES-1:0]            move_mask;
  trim_delta_t [   LANES-1:0]            move_delta;

  // Automatic request
  logic                                  auto_request;
  logic        [   LANES-1:0]            auto_mask;
  trim_code_t  [   LANES-1:0]            auto_code;
  event_base_t [   LANES-1:0]            auto_base;
  trim_delta_t [   LANES-1:0]            auto_delta;
  logic        [   LANES-1:0]            auto_up;
  logic                                  auto_rail;
  logic                                  auto_ok;
  logic                                  auto_load;  // operands taken, even if nothing moves
  logic                                  auto_accept;
  logic                                  auto_dropped;
  logic                                  auto_landed;
  logic                                  auto_start_q;  // accepted in the cycle before
  logic        [   LANES-1:0]            auto_mask_q;
  logic        [   LANES-1:0]            auto_up_q;
  trim_step_t  [   LANES-1:0]            event_step;  // running steps after this edge's writes

  // Step learning
  logic        [   LANES-1:0]            learn_we;
  trim_step_t  [   LANES-1:0]            learn_step;

  // Switch landings, bit k lands k slots after this one
  logic        [SETTLE_MAX:0]            switch_pipe_q;
  logic        [SETTLE_MAX:0]            switch_pipe_d;
  logic                                  switch_land;

  // Unsettled run after a switch, reset or calibration reset strobe
  logic        [SETTLE_W-1:0]            unsettled_count_q;
  logic        [SETTLE_W-1:0]            unsettled_count_d;
  logic        [SETTLE_W-1:0]            unsettled_load;
  logic                                  unsettled;

  // Landing of an event cancelled by a calibration reset after its strobe
  logic                                  lost_q;  // landing slot not reached yet
  logic                                  lost_d;
  logic                                  stranded_q;  // at or past that landing, reset not taken
  logic                                  stranded_d;

  // Physical codes
  trim_code_t  [   LANES-1:0]            code_out_q;  // the trim port
  trim_code_t  [   LANES-1:0]            code_out_d;
  logic                                  update_q;
  logic                                  update_d;
  trim_code_t  [   LANES-1:0]            switch_phys;
  lane_idx_t   [   MODES-1:0][LANES-1:0] inverse;  // logical lane feeding each physical lane
  lane_idx_t   [   MODES-1:0][LANES-1:0] inverse_q;
  trim_code_t  [   LANES-1:0]            phys_other_q;  // mode that does not run after this slot

  // Decisions of this slot
  mode_e                                 mode;  // code context, event operands, trim port
  mode_e                                 step_mode;  // step context
  mode_e                                 learn_mode;  // step learning
  mode_e                                 mode_next;
  mode_e                                 mode_other;
  logic                                  move_ok;
  logic                                  move_accept;
  logic                                  accept;  // operands are taken
  logic                                  event_start;  // the event becomes busy
  logic        [   LANES-1:0]            start_mask;
  logic                                  event_strobe;  // registered in the cycle before
  logic                                  flagged_strobe;
  logic                                  land_now;  // registered in the cycle before
  logic                                  move_refused;

  // Decisions of the next slot
  logic                                  busy_next;
  logic                                  event_strobe_next;
  logic                                  land_now_next;
  logic                                  flagged_next;

  // SLOT DECISION
  assign mode_next = ctx_link_i.switch_take ? ctx_link_i.switch_mode : ctx_link_i.mode;

  // RUNNING MODE COPIES
  // The unit keeps its own copies of the running mode, loaded from the mode after each slot, so
  // the mode selects of the code, step and learner contexts start at a local register with a
  // small fanout instead of at the link from the contexts unit. The copies are written out rather
  // than generated, so the formal scripts that read this unit as a black box see no new parameter.
  tic_copy_reg #(
      .T    (mode_e),
      .RESET(MODE_SINGLE)
  ) u_mode_code (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (mode_next),
      .q_o   (mode)
  );

  tic_copy_reg #(
      .T    (mode_e),
      .RESET(MODE_SINGLE)
  ) u_mode_step (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (mode_next),
      .q_o   (step_mode)
  );

  tic_copy_reg #(
      .T    (mode_e),
      .RESET(MODE_SINGLE)
  ) u_mode_learn (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (mode_next),
      .q_o   (learn_mode)
  );

  // EVENT REQUESTS
  // A requested calibration reset cancels the event from the slot after the request, and keeps
  // cancelling events accepted until it is taken, so none of them strobes or lands.
  assign busy = busy_q && !ctx_link_i.cal_pending;

  // An automatic event accepted in the cycle before counts as busy for every request.
  assign move_ok = cmd_i.freeze && !busy && !auto_start_q && !ctx_link_i.apply_pending;
  assign move_accept = cmd_i.move_req && move_ok;

  // An automatic request comes in the cycle before its request edge, so it is judged on the state
  // after this slot, as a move written at that edge is. A landing or an apply taken on this slot
  // leaves nothing busy or pending, and an event started, an apply accepted or a calibration reset
  // requested in this cycle refuses it.
  // The generation includes the advance of a switch, a skew apply or a reference change taken on
  // this slot, and the count cannot wrap between the window's last slot and the request.
  assign auto_ok = !cmd_i.freeze && auto_event_i.enable && !busy_d && !ctx_next_i.apply_pending &&
                   !ctx_next_i.cal_pending && !ctx_link_i.switch_take &&
                   auto_event_i.gen == gen_next_i;
  assign auto_accept = auto_request && auto_ok;
  assign auto_dropped = auto_request && !auto_ok;

  // The operands of a request are loaded whenever it is acceptable, before the tracking check has
  // found a channel to move, which keeps the check off the wide operand registers. A request that
  // moves nothing leaves them unused, because it is only taken while no event is busy.
  assign auto_load = (auto_event_i.acquire || auto_event_i.track) && auto_ok;

  // An automatic event starts in the cycle after acceptance, like a move accepted at its request
  // edge. This also keeps the tracking check of the working set off the next-slot decision.
  assign accept = move_accept || auto_load;
  assign event_start = move_accept || auto_start_q;
  assign start_mask = auto_start_q ? auto_mask_q : move_mask;
  assign flagged_strobe = boot_q || ctx_link_i.switch_take || ctx_link_i.cal_take;

  // A switch drops an event whose strobe has not gone out, including one starting this cycle.
  assign move_refused = (cmd_i.move_req && !move_ok) ||
                        (ctx_link_i.switch_take && ((busy && !strobed_q) || event_start));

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

  // AUTOMATIC REQUEST
  // The request of edge k is judged on the mode running after slot k - 1, with that mode's working
  // set and codes after the slot, so a switch on slot k - 1 counts.
  tic_trim_auto u_auto (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .auto_event_i(auto_event_i),
      .mode_next_i (mode_next),
      .skew_next_i (ctx_next_i.work_skew),
      .code_next_i (code_d[mode_next]),
      .request_o   (auto_request),
      .mask_o      (auto_mask),
      .code_o      (auto_code),
      .base_o      (auto_base),
      .delta_o     (auto_delta),
      .up_o        (auto_up),
      .rail_o      (auto_rail)
  );

  // EVENT OPERANDS
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      move_mask[l]  = cmd_i.stage_code[l] != code_q[mode][l];
      move_delta[l] = $signed({1'b0, cmd_i.stage_code[l]}) - $signed({1'b0, code_q[mode][l]});
    end

    if (auto_load) begin
      accept_code  = auto_code;
      accept_base  = auto_base;
      accept_delta = auto_delta;
    end else begin
      accept_code = cmd_i.stage_code;
      for (int l = 0; l < LANES; l++) begin
        accept_base[l] = event_base_t'(ctx_link_i.work_skew[l]);
      end
      accept_delta = move_delta;
    end
  end

  // EVENT STATE AFTER THIS SLOT
  always_comb begin
    busy_d       = busy_q;
    strobed_d    = strobed_q;
    mask_d       = mask_q;
    land_count_d = land_count_q;
    cal_event_d  = cal_event_q;
    prep_count_d = prep_count_q == '0 ? '0 : prep_count_q - 1'b1;
    if (((busy_q && strobed_q) || lost_q) && land_count_q != '0) begin
      land_count_d = land_count_q - 1'b1;
    end

    if (ctx_link_i.cal_take) begin
      busy_d       = 1'b1;
      strobed_d    = 1'b1;
      cal_event_d  = 1'b1;
      prep_count_d = '0;
      mask_d       = '0;
      land_count_d = cmd_i.settle;
    end else if (ctx_link_i.switch_take || land_now || ctx_link_i.cal_pending) begin
      busy_d       = 1'b0;
      strobed_d    = 1'b0;
      prep_count_d = '0;
      mask_d       = kept_d ? mask_q : '0;
    end else if (event_start) begin
      busy_d       = 1'b1;
      cal_event_d  = 1'b0;
      prep_count_d = PREP_LOAD;
      mask_d       = start_mask;
    end else if (event_strobe) begin
      strobed_d    = 1'b1;
      land_count_d = cmd_i.settle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      strobed_q    <= 1'b0;
      cal_event_q  <= 1'b0;
      prep_count_q <= '0;
      mask_q       <= '0;
      land_count_q <= '0;
      auto_q       <= 1'b0;
      acquire_q    <= 1'b0;
      groups_q     <= '0;
      phys_load_q  <= 1'b0;
      auto_start_q <= 1'b0;
      auto_mask_q  <= '0;
      auto_up_q    <= '0;
    end else begin
      busy_q       <= busy_d;
      strobed_q    <= strobed_d;
      cal_event_q  <= cal_event_d;
      prep_count_q <= prep_count_d;
      mask_q       <= mask_d;
      land_count_q <= land_count_d;
      phys_load_q  <= accept;
      auto_start_q <= auto_accept;
      if (auto_accept) begin
        auto_mask_q <= auto_mask;
        auto_up_q   <= auto_up;
        auto_q      <= 1'b1;
        acquire_q   <= auto_event_i.acquire;
        groups_q    <= auto_event_i.groups;
      end else if (ctx_link_i.cal_take || move_accept) begin
        auto_q <= 1'b0;
      end
    end
  end

  // PAIRS KEPT FOR A SWITCH
  // A calibration reset that cancels an event after its strobe leaves the event's mask and held
  // pairs in place until the reset is taken, so a switch taken in between still folds them into the
  // outgoing context. The first such switch uses them up.
  assign kept_d = !ctx_link_i.cal_take && !ctx_link_i.switch_take &&
                  (kept_q || (strobed_q && !cal_event_q && ctx_link_i.cal_pending));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= 1'b0;
    end else begin
      kept_q <= kept_d;
    end
  end

  // NEXT SLOT DECISION
  // The strobe and the landing of slot n + 1 are decided in the cycle before edge n + 1 from the
  // event state after slot n, so the trim port comes straight from flops.
  // A strobed event is always busy, so the landing does not wait for the busy flag.
  assign busy_next = busy_d && !ctx_next_i.cal_pending;
  assign event_strobe_next = busy_next && !strobed_d && prep_count_d == '0 &&
                             ctx_next_i.event_ok && !ctx_next_i.switch_take &&
                             !ctx_next_i.cal_take;
  assign land_now_next = strobed_d && land_count_d == '0 && !ctx_next_i.cal_pending;
  assign flagged_next = !started_q || ctx_next_i.switch_take || ctx_next_i.cal_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_strobe <= 1'b0;
      land_now     <= 1'b0;
    end else begin
      event_strobe <= event_strobe_next;
      land_now     <= land_now_next;
    end
  end

  // HELD PAIRS
  always_ff @(posedge clk_i) begin
    if (accept) begin
      event_code_q <= accept_code;
      event_ref_q  <= auto_event_i.est_ref;
    end
  end

  // An event takes the steps after the writes of its request edge. Those of an automatic event
  // arrive in the cycle after its operands are loaded, so its pairs start a cycle later, when a
  // move's do. A channel of the event never takes a learned step in its start cycle, so only the
  // step write is merged, which keeps the learner's adders off the learner's own arming check.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      event_step[l] = step_q[step_mode][l];
      if (cmd_i.step_we && cmd_i.step_lane == lane_idx_t'(l)) begin
        event_step[l] = cmd_i.step_data;
      end
    end
  end

  // A move accepted while a calibration reset waits is cancelled before it strobes, so its operands
  // are not taken. This keeps the pairs of an event that the reset cancelled after its strobe.
  assign prep_load  = accept && !ctx_link_i.cal_pending;
  assign prep_start = event_start && !ctx_link_i.cal_pending;

  tic_trim_prep u_prep (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (prep_load),
      .start_i(prep_start),
      .base_i (accept_base),
      .delta_i(accept_delta),
      .step_i (event_step),
      .skew_o (held_skew),
      .esq_o  (held_esq),
      .done_o (prep_done)
  );

  always_ff @(posedge clk_i) begin
    if (phys_load_q) begin
      for (int p = 0; p < LANES; p++) begin
        event_phys_q[p] <= event_code_q[inverse_q[mode][p]];
      end
    end
  end

  // STEP LEARNING
  tic_trim_learn u_learn (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mode_i         (learn_mode),
      .skew_i         (ctx_link_i.work_skew),
      .mode_next_i    (ctx_next_i.mode),
      .skew_next_i    (ctx_next_i.work_skew),
      .step_i         (step_q[learn_mode]),
      .update_i       (auto_event_i.learn),
      .update_groups_i(auto_event_i.learn_groups),
      .settled_i      (auto_event_i.learn_settled),
      .update_ref_i   (auto_event_i.est_ref),
      .period_i       (auto_event_i.learn_period),
      .shift_i        (auto_event_i.learn_shift),
      .event_i        (event_start),
      .event_mask_i   (start_mask),
      .track_i        (auto_start_q && !acquire_q),
      .up_i           (auto_up_q),
      .event_ref_i    (event_ref_q),
      .event_step_i   (event_step),
      .land_i         (auto_landed),
      .held_skew_i    (held_skew),
      .idle_i         (ctx_link_i.switch_take || ctx_link_i.cal_take),
      .clear_i        (ctx_link_i.cal_take),
      .step_we_o      (learn_we),
      .step_o         (learn_step)
  );

  // CONTEXTS
  always_comb begin
    code_d = code_q;
    step_d = step_q;

    if (event_strobe) begin
      code_d[mode] = event_code_q;
    end

    // A learned step is taken at the read point, and a step write at the same edge wins.
    for (int l = 0; l < LANES; l++) begin
      if (learn_we[l]) begin
        step_d[step_mode][l] = learn_step[l];
      end
    end

    if (cmd_i.step_we) begin
      step_d[step_mode][cmd_i.step_lane] = cmd_i.step_data;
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
  // The mode that does not run after this slot keeps its codes, so its physical codes are kept
  // ready for a switch. A switch needs them in the cycle before its slot, at least two slots after
  // the previous switch, which the register stage meets. The running mode's physical codes are the
  // trim port itself.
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

  assign mode_other = mode_e'(!mode_next);

  always_ff @(posedge clk_i) begin
    inverse_q <= inverse;
    for (int p = 0; p < LANES; p++) begin
      phys_other_q[p] <= code_q[mode_other][inverse_q[mode_other][p]];
    end
  end

  // TRIM PORT
  assign switch_phys = ctx_next_i.switch_mode == ctx_next_i.mode ? code_out_q : phys_other_q;

  always_comb begin
    if (ctx_next_i.cal_take) begin
      code_out_d = {LANES{TRIM_RESET}};
    end else if (ctx_next_i.switch_take) begin
      code_out_d = switch_phys;
    end else if (event_strobe_next) begin
      code_out_d = event_phys_q;
    end else begin
      code_out_d = code_out_q;
    end
  end

  assign update_d = flagged_next || event_strobe_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_out_q <= {LANES{TRIM_RESET}};
      update_q   <= 1'b0;
    end else begin
      code_out_q <= code_out_d;
      update_q   <= update_d;
    end
  end

  assign trim_code_o   = code_out_q;
  assign trim_update_o = update_q;

  // SWITCH LANDINGS
  // A second switch can be taken two slots after the first, before the first has landed, so every
  // switch keeps its own landing.
  always_comb begin
    switch_pipe_d = switch_pipe_q >> 1;
    if (ctx_link_i.switch_take) begin
      switch_pipe_d[cmd_i.settle] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_pipe_q <= '0;
    end else begin
      switch_pipe_q <= switch_pipe_d;
    end
  end

  assign switch_land = switch_pipe_q[0];

  // UNSETTLED RUN
  assign unsettled_load = cmd_i.settle + 1'b1;
  assign unsettled = flagged_strobe || unsettled_count_q != '0 || stranded_q;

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

  // CANCELLED LANDING
  // The converter still takes the codes of an event strobed before a calibration reset cancelled its
  // landing commit. The landing count keeps running, and from the landing slot until the reset is
  // taken every slot is unsettled. The run is kept in a register, so the slot's flag stays a decode
  // of flops and the next-slot decision does not see it.
  assign lost_d = !ctx_link_i.cal_take &&
                  ((strobed_d && !cal_event_d && ctx_next_i.cal_pending) ||
                   (lost_q && land_count_q != '0));
  assign stranded_d = !ctx_link_i.cal_take && (stranded_q || (lost_d && land_count_d == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q     <= 1'b0;
      stranded_q <= 1'b0;
    end else begin
      lost_q     <= lost_d;
      stranded_q <= stranded_d;
    end
  end

  // LINKS AND STATUS
  always_comb begin
    trim_link_o.land_now    = land_now;
    trim_link_o.land_mask   = strobed_q || kept_q ? mask_q : '0;
    trim_link_o.land_skew   = held_skew;
    trim_link_o.land_esq    = held_esq;
    trim_link_o.unsettled   = unsettled;
    trim_link_o.event_busy  = busy;
    trim_link_o.switch_land = switch_land;
  end

  // An event never strobes in the cycle it starts, so the mask of a strobed or kept event is the
  // one already held, and the software move compare stays off this output.
  always_comb begin
    trim_next_o.land_now    = land_now_next;
    trim_next_o.land_mask   = (strobed_d && !ctx_link_i.cal_take) || kept_d ? mask_q : '0;
    trim_next_o.land_skew   = held_skew;
    trim_next_o.land_esq    = held_esq;
    trim_next_o.unsettled   = flagged_next || unsettled_count_d != '0 || stranded_d;
    trim_next_o.event_busy  = busy_next;
    trim_next_o.switch_land = switch_pipe_d[0];
  end

  always_comb begin
    status_o.code          = code_q[mode];
    status_o.step          = step_q[step_mode];
    status_o.event_pending = busy;
    status_o.move_refused  = move_refused;
    status_o.rail          = auto_rail;
  end

  // A switch on the landing slot cancels the landing.
  assign auto_landed = land_now && auto_q && !ctx_link_i.switch_take;

  always_comb begin
    auto_status_o.accepted       = auto_accept;
    auto_status_o.dropped        = auto_dropped;
    auto_status_o.landed         = auto_landed;
    auto_status_o.landed_acquire = auto_landed && acquire_q;
    auto_status_o.landed_groups  = auto_landed ? groups_q : '0;
    auto_status_o.rail           = auto_rail;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic      [        31:0]               slot_count_q;
  logic      [        31:0]               land_slot_q;
  logic                                   update_past_q;
  logic      [SETTLE_MAX:0]               switch_history_q;  // bit k: switch on the slot k + 1 back
  logic      [SETTLE_MAX:0][SETTLE_W-1:0] settle_history_q;
  logic                                   switch_land_expected;
  logic                                   event_strobe_now;
  logic                                   ref_code_kept;
  lane_idx_t                              ref_offset;
  logic      [        31:0]               event_land_slot_q;  // of the last event strobe
  logic                                   event_live_q;  // strobed, not landed or cancelled yet
  logic                                   event_lost_q;  // cancelled by a reset not yet taken
  logic                                   event_lost_now;
  logic                                   past_lost_landing;
  logic      [   LANES-1:0]               event_mask_q;  // of the last event strobe
  skew_t     [   LANES-1:0]               event_skew_q;
  esq_t      [   LANES-1:0]               event_esq_q;
  logic                                   event_folded_q;  // a switch has taken the lost pairs
  logic                                   lost_fold;  // switch that must fold the lost pairs
  logic                                   pairs_presented;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
      land_slot_q <= '0;
      update_past_q <= 1'b0;
      switch_history_q <= '0;
      settle_history_q <= '0;
    end else begin
      slot_count_q  <= slot_count_q + 1'b1;
      update_past_q <= trim_update_o;
      if (event_strobe || ctx_link_i.cal_take) begin
        land_slot_q <= slot_count_q + 32'(cmd_i.settle) + 1'b1;
      end
      switch_history_q <= {switch_history_q[SETTLE_MAX-1:0], ctx_link_i.switch_take};
      settle_history_q <= {settle_history_q[SETTLE_MAX-1:0], cmd_i.settle};
    end
  end

  // Event strobes followed by slot number. A pending reset cancels before a switch on the same
  // slot does, and the switch then folds the cancelled event's pairs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_land_slot_q <= '0;
      event_live_q      <= 1'b0;
      event_lost_q      <= 1'b0;
      event_folded_q    <= 1'b0;
    end else begin
      if (event_strobe) begin
        event_land_slot_q <= slot_count_q + 32'(cmd_i.settle) + 1'b1;
      end
      if (event_strobe || ctx_link_i.cal_take) begin
        event_folded_q <= 1'b0;
      end else if (lost_fold) begin
        event_folded_q <= 1'b1;
      end
      if (ctx_link_i.cal_take) begin
        event_live_q <= 1'b0;
        event_lost_q <= 1'b0;
      end else if (ctx_link_i.cal_pending && event_live_q) begin
        event_live_q <= 1'b0;
        event_lost_q <= 1'b1;
      end else if (event_strobe) begin
        event_live_q <= 1'b1;
      end else if (land_now || ctx_link_i.switch_take) begin
        event_live_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_strobe) begin
      event_mask_q <= mask_q;
      event_skew_q <= held_skew;
      event_esq_q  <= held_esq;
    end
  end

  assign event_lost_now = !ctx_link_i.cal_take &&
                          (event_lost_q || (event_live_q && ctx_link_i.cal_pending));
  assign past_lost_landing = event_lost_now && slot_count_q >= event_land_slot_q;
  assign lost_fold = ctx_link_i.switch_take && event_lost_now && !event_folded_q;
  assign pairs_presented = trim_link_o.land_mask == event_mask_q &&
                           trim_link_o.land_skew == event_skew_q &&
                           trim_link_o.land_esq == event_esq_q;

  always_comb begin
    switch_land_expected = 1'b0;
    for (int k = 0; k <= SETTLE_MAX; k++) begin
      if (switch_history_q[k] && int'(settle_history_q[k]) == k) begin
        switch_land_expected = 1'b1;
      end
    end
  end

  // Strobe of this slot as the trim events define it, from the state before the slot
  assign event_strobe_now = busy && !strobed_q && prep_count_q == '0 && ctx_link_i.event_ok &&
                            !ctx_link_i.switch_take && !ctx_link_i.cal_take;

  // The reference channel of every group of an automatic event keeps its code.
  always_comb begin
    ref_offset = event_ref_q;
    if (mode == MODE_DUAL) begin
      ref_offset[LANE_W-1] = 1'b0;
    end
    ref_code_kept = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      lane_idx_t ref_lane;
      ref_lane = ref_offset;
      if (mode == MODE_DUAL) begin
        ref_lane[LANE_W-1] = g[0];
      end
      if (groups_q[g] && (mode == MODE_DUAL || g == 0) &&
          event_code_q[ref_lane] != code_q[mode][ref_lane]) begin
        ref_code_kept = 1'b0;
      end
    end
  end

  `TIC_TRIM_ASSERT(a_landing_slot, !land_now || slot_count_q == land_slot_q)

  `TIC_TRIM_ASSERT(a_switch_land_slot, switch_land == switch_land_expected)

  `TIC_TRIM_ASSERT(a_pending_reset_cancels,
                   ctx_link_i.cal_pending && !ctx_link_i.cal_take |=> !busy_q)

  // From the landing slot of an event whose landing a reset cancelled after the strobe, every slot
  // before the reset is taken is unsettled, and no other slot is held unsettled this way.
  `TIC_TRIM_ASSERT(a_cancelled_landing_unsettled, past_lost_landing |-> unsettled)

  `TIC_TRIM_ASSERT(a_stranded_after_landing,
                   stranded_q && !ctx_link_i.cal_take |-> past_lost_landing)

  `TIC_TRIM_ASSERT(a_lost_waits_reset, lost_q || stranded_q |-> ctx_link_i.cal_pending)

  // The first switch taken while the reset waits folds the cancelled event's own pairs, as a switch
  // does for a busy event after its strobe. No other switch folds anything.
  `TIC_TRIM_ASSERT(a_lost_pairs_fold, lost_fold |-> pairs_presented)

  `TIC_TRIM_ASSERT(
      a_fold_only_strobed,
      ctx_link_i.switch_take && trim_link_o.land_mask != '0 |-> event_live_q || lost_fold)

  // Strobes on consecutive slots are legal only when the second is a switch or calibration reset.
  `TIC_TRIM_ASSERT(
      a_update_pulse,
      !(update_past_q && trim_update_o) || ctx_link_i.switch_take || ctx_link_i.cal_take)

  `TIC_TRIM_ASSERT(a_codes_change_on_strobe, code_out_d == code_out_q || update_d)

  `TIC_TRIM_ASSERT(a_strobe_decided_ahead, event_strobe == event_strobe_now)

  `TIC_TRIM_ASSERT(a_landing_decided_ahead, land_now == (busy && strobed_q && land_count_q == '0))

  `TIC_TRIM_ASSERT(a_update_is_strobe, trim_update_o == (flagged_strobe || event_strobe))

  `TIC_TRIM_ASSERT(a_pairs_ready, event_strobe |-> prep_done)

  `TIC_TRIM_ASSERT(a_pairs_held, busy && strobed_q && mask_q != '0 |-> prep_done)

  `TIC_TRIM_ASSERT(a_reference_code_kept, event_strobe && auto_q |-> ref_code_kept)

  `TIC_TRIM_ASSERT(a_auto_one_request, !(auto_event_i.acquire && auto_event_i.track))

  `TIC_TRIM_ASSERT(a_auto_not_with_move, !(auto_load && move_accept))

  // Operands are loaded only while no event needs the held pairs after this slot.
  `TIC_TRIM_ASSERT(a_pairs_free, accept |-> !busy || land_now)

  `TIC_TRIM_ASSERT(a_auto_start_idle, auto_start_q |-> !busy_q)

  `TIC_TRIM_ASSERT(a_event_not_learning, event_start |-> (learn_we & start_mask) == '0)

  `TIC_TRIM_ASSERT(a_next_mask_held, trim_next_o.land_mask == (strobed_d || kept_d ? mask_d : '0))

  `TIC_TRIM_ASSERT(a_strobed_busy, !strobed_q || busy_q)

  for (genvar m = 0; m < MODES; m++) begin : g_mode_assert
    for (genvar l = 0; l < LANES; l++) begin : g_lane_assert
      `TIC_TRIM_ASSERT(a_step_range, step_q[m][l] >= STEP_LEARN_MIN)
    end
  end

  `TIC_TRIM_ASSERT(
      a_mode_copies,
      mode == ctx_link_i.mode && step_mode == ctx_link_i.mode && learn_mode == ctx_link_i.mode)

  `TIC_TRIM_ASSERT(a_settle_range, cmd_i.settle >= SETTLE_MIN && cmd_i.settle <= SETTLE_MAX)

  // X checks have no meaning in a two-state proof.
`ifndef FORMAL
  `TIC_TRIM_ASSERT(a_outputs_known, !$isunknown({trim_update_o, trim_code_o, land_now, unsettled,
                                                 busy, move_refused, switch_land,
                                                 auto_status_o.accepted, auto_status_o.dropped,
                                                 auto_status_o.landed}))
`endif

  `undef TIC_TRIM_ASSERT
`endif

endmodule
