// Unit testbench of tic_trim against a slot-level model of trim events and step learning.
module tic_trim_tb;
  import tic_pkg::*;

  // Figures of the specification, typed in rather than taken from the design
  localparam int M = LANES;
  localparam longint PREP = longint'(M) + 4;
  localparam int CODE_RESET = 64;
  localparam int CODE_TOP = 127;
  localparam int STEP_RESET = 2097;
  localparam int STEP_LOW = 1888;
  localparam int LEARN_LOW = 1510;
  localparam int STEP_HIGH = 65535;
  localparam int SKEW_LIMIT = 31457;
  localparam int THRESHOLD_LOW = 1048;

  typedef enum int {
    IDLE,
    ARMED,
    OBSERVE
  } learner_e;

  // Slot-level decisions of the contexts unit, one slot ahead
  typedef struct {
    bit event_ok;
    bit switch_take;
    int switch_mode;
    bit cal_take;
    bit apply_pending;
    bit cal_pending;
    bit gen_step;  // a skew apply or a reference change taken on the slot
    int mode;  // running mode before the slot
  } plan_t;

  // DUT
  logic                     clk;
  logic                     rst_n;
  trim_cmd_t                cmd;
  trim_status_t             status;
  lane_map_t    [MODES-1:0] lane_map;
  ctx_link_t                ctx_link;
  ctx_link_t                ctx_next;
  trim_link_t               trim_link;
  trim_link_t               trim_next;
  gen_t                     gen;
  auto_event_t              auto_event;
  auto_status_t             auto_status;
  trim_code_t   [LANES-1:0] trim_code;
  logic                     trim_update;

  tic_trim dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cmd_i        (cmd),
      .status_o     (status),
      .lane_map_i   (lane_map),
      .ctx_link_i   (ctx_link),
      .ctx_next_i   (ctx_next),
      .trim_link_o  (trim_link),
      .trim_next_o  (trim_next),
      .gen_next_i   (gen),
      .auto_event_i (auto_event),
      .auto_status_o(auto_status),
      .trim_code_o  (trim_code),
      .trim_update_o(trim_update)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // MODEL STATE
  int code[2][M];
  int step[2][M];
  int work[2][M];  // working sets, kept here in place of tic_ctx
  int work_slot[2][M];  // as they stand before the present slot
  int map[2][M];  // physical lane of each logical lane
  int port[M];
  int mode;
  longint settle;
  int gen_now;
  longint slot;

  bit ev_busy;
  bit ev_cal;
  bit ev_strobed;
  bit ev_auto;
  bit ev_acquire;
  bit [1:0] ev_groups;
  longint ev_ready;
  longint ev_land;
  int ev_ref;
  bit ev_mask[M];
  int ev_code[M];
  int ev_pair[M];
  int ev_esq[M];
  bit pend_auto;  // automatic event accepted in the cycle before
  bit pend_acquire;
  bit [1:0] pend_groups;
  int pend_ref;
  bit pend_mask[M];
  int pend_code[M];
  int pend_base[M];
  int pend_delta[M];
  int pend_dir[M];

  longint unsettled_until;
  longint switch_land_slots[$];
  longint cancel_land;  // landing slot of a strobed event that a waiting calibration reset cancelled
  bit cancel_fold;  // its held pairs still fold on a switch

  int last[2][M];
  int trend[2][M];
  int period_count[2][2];
  learner_e learner[M];
  int learn_dir[M];
  int learn_x0[M];
  int learn_trend[M];
  int learn_count[M];

  // Contexts unit
  plan_t plan_now;
  plan_t plan_next;
  longint last_switch;
  longint map_change;
  bit cal_request;

  // Stimulus of the present cycle
  bit move_req;
  bit freeze;
  int stage[M];
  bit step_write;
  int step_lane;
  int step_value;
  bit req_acquire;
  bit req_track;
  bit [1:0] req_groups;
  int req_code[M];
  int req_base[M];
  int req_gen;
  bit req_enable;
  int req_ref;
  int req_threshold;
  bit learn;
  bit [1:0] learn_groups;
  bit [1:0] learn_settled;
  bit [1:0] settled;  // of each group at its last tracker update
  int learn_period;
  int learn_shift;

  // Expected outputs of the present cycle
  bit exp_update;
  bit exp_refused;
  bit exp_accepted;
  bit exp_dropped;
  bit exp_rail;
  bit exp_landed;
  bit exp_land_now;
  bit exp_busy;
  bit exp_unsettled;
  bit exp_switch_land;
  bit exp_next_busy;
  bit exp_next_land;
  bit exp_fold;
  int exp_status_code[M];
  int exp_status_step[M];

  // Knobs
  int p_move;
  int p_auto;
  int p_learn;
  int p_switch;
  int p_cal;
  int p_step;
  int p_event_ok;
  int p_freeze;
  int p_apply;
  int p_gen;
  bit force_gen;
  bit plant;  // working set follows true steps, for the learning run
  bit force_switch;  // next slot switches to the other mode
  int force_apply;  // apply pending after the next slot: -1 random, 0 or 1 as given
  bit hold_sets;  // no write-backs
  bit jump_sets;  // write-backs of jump_value into every lane at the next edge
  int jump_value[M];
  int drift_kind[M];  // write-back at the next edge: 0 none, 1 toward target, 2 step, 3 jump
  int drift_value[M];
  int true_step[M];
  int plant_target[M];
  bit plant_active[M];

  // Results
  int errors;
  int print_budget;  // error lines still to print
  longint total_slots;
  int checks;
  int count_move;
  int count_acquire;
  int count_track;
  int count_dropped;
  int count_land;
  int count_fold;
  int count_cancel_fold;
  int count_cancel_run;
  int count_cal;
  int count_switch;
  int count_rail;
  int count_armed;
  int count_learned;
  int count_strobe;

  // HELPERS
  function automatic int clamp(longint value, int low, int high);
    if (value < longint'(low)) return low;
    if (value > longint'(high)) return high;
    return int'(value);
  endfunction

  function automatic int half_square(int d);
    return int'((longint'(d) * longint'(d) + 64'd16384) >> 15);
  endfunction

  function automatic int group_size(int m);
    return m == 0 ? M : M / 2;
  endfunction

  function automatic int group_of(int m, int lane);
    return lane / group_size(m);
  endfunction

  function automatic int ref_of(int m, int group, int est_ref);
    return group * group_size(m) + est_ref % group_size(m);
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic bit chance(int per_mille);
    return $urandom_range(0, 999) < per_mille;
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (print_budget > 0) $display("[%0t] slot %0d: %s", $time, slot, what);
      print_budget--;
    end
  endtask

  function automatic void set_port_from(int m);
    for (int l = 0; l < M; l++) port[map[m][l]] = code[m][l];
  endfunction

  // MODEL RESET
  function automatic void model_reset();
    for (int m = 0; m < 2; m++) begin
      for (int l = 0; l < M; l++) begin
        code[m][l]  = CODE_RESET;
        step[m][l]  = STEP_RESET;
        last[m][l]  = 0;
        trend[m][l] = 0;
      end
      period_count[m][0] = 0;
      period_count[m][1] = 0;
    end
    for (int l = 0; l < M; l++) begin
      port[l] = CODE_RESET;
      learner[l] = IDLE;
    end
    settled = '0;
    mode = 0;
    ev_busy = 0;
    ev_cal = 0;
    ev_strobed = 0;
    ev_auto = 0;
    pend_auto = 0;
    unsettled_until = -1;
    switch_land_slots.delete();
    cancel_land = -1;
    cancel_fold = 0;
    gen_now = 0;
    last_switch = -10;
    map_change = -10;
    plan_now = '{
        event_ok: 1,
        switch_take: 0,
        switch_mode: 0,
        cal_take: 0,
        apply_pending: 0,
        cal_pending: 0,
        gen_step: 0,
        mode: 0
    };
  endfunction

  // AUTOMATIC REQUEST OF THE SPECIFICATION
  // Returns whether the request is an event, with its channels, codes, and the base and code step
  // of each held pair. The request is judged on mode m, the one running after the slot, with its
  // working set and codes after the slot. The pairs take the steps after the writes of the request
  // edge, which the next cycle carries, so they are formed when the event starts.
  function automatic bit form_request(input int m, input int work_after[M], input int code_after[M],
                                      output bit mask[M], output int new_code[M],
                                      output int base[M], output int delta[M], output int dir[M],
                                      output bit rail);
    bit any = 0;
    rail = 0;
    for (int l = 0; l < M; l++) begin
      int g = group_of(m, l);
      bit member = req_groups[g] && (m == 1 || g == 0);
      bit is_ref = l == ref_of(m, g, req_ref);
      int d = work_after[l];
      mask[l] = 0;
      new_code[l] = code_after[l];
      base[l] = 0;
      delta[l] = 0;
      dir[l] = d > 0 ? 1 : -1;
      if (!member || is_ref) continue;
      if (req_acquire) begin
        mask[l] = 1;
        new_code[l] = req_code[l];
        base[l] = req_base[l];
        delta[l] = new_code[l] - code_after[l];
      end else if ((d < 0 ? -d : d) > req_threshold) begin
        if ((d > 0 && code_after[l] == CODE_TOP) || (d < 0 && code_after[l] == 0)) begin
          rail = 1;
        end else begin
          mask[l] = 1;
          new_code[l] = code_after[l] + dir[l];
          base[l] = d;
          delta[l] = dir[l];
        end
      end
      any |= mask[l];
    end
    return req_acquire || (req_track && any);
  endfunction

  // ONE SLOT OF THE MODEL
  // Processes slot n with the decisions of the contexts unit and the requests of its cycle.
  function automatic void model_slot(longint n);
    bit soft_ok, soft_accept, auto_req, auto_ok, auto_accept, rail, start_auto;
    bit req_mask[M];
    int req_new[M], req_from[M], req_delta[M], req_dir[M];
    bit land;
    int work_after[M];
    int work_before[M];
    bit event_on[M];
    bit learn_update[M];
    int v[M];
    int mode_after;
    int view_work[M];
    int view_code[M];

    for (int l = 0; l < M; l++) begin
      exp_status_code[l] = code[plan_now.mode][l];
      exp_status_step[l] = step[plan_now.mode][l];
      work_before[l] = work[mode][l];
      work_after[l] = work[mode][l];
      event_on[l] = 0;
    end
    exp_update = n == 0;
    if (n == 0) unsettled_until = 1 + settle;
    exp_refused = 0;
    exp_landed = 0;
    exp_fold = 0;

    // A requested calibration reset cancels the busy event from the slot after the request. The
    // converter still takes the codes of a strobed event on its landing slot, so its held pairs
    // fold on a switch and the slots from its landing are flagged until the reset is taken.
    if (plan_now.cal_pending && ev_busy && ev_strobed && !ev_cal) begin
      cancel_land = ev_land;
      cancel_fold = 1;
    end
    if (plan_now.cal_pending) ev_busy = 0;
    exp_busy = ev_busy;

    // Requests of this cycle. A move is judged on the state before the slot. An automatic request
    // comes a cycle ahead of its request edge, so its channels come from the running mode, working
    // set and codes after the slot, and it is accepted below on the state after the slot.
    start_auto = pend_auto;
    pend_auto = 0;
    soft_ok = freeze && !ev_busy && !start_auto && !plan_now.apply_pending;
    soft_accept = move_req && soft_ok;
    exp_refused = move_req && !soft_ok;
    view_after_slot(n, mode_after, view_work, view_code);
    auto_req = (req_acquire || req_track) && form_request(
        mode_after, view_work, view_code, req_mask, req_new, req_from, req_delta, req_dir, rail);
    exp_rail = req_track && !req_acquire && rail;
    if (exp_rail) count_rail++;

    // Tracker update terms at the read point, from the working set before the slot
    for (int l = 0; l < M; l++) begin
      int g = group_of(mode, l);
      learn_update[l] = learn && learn_groups[g];
      v[l] = work[mode][l] - work[mode][ref_of(mode, g, req_ref)];
    end

    // The landing flag to the contexts unit, which a switch on the slot overrides
    exp_land_now = ev_busy && ev_strobed && ev_land == n;

    // Mode switch
    if (plan_now.switch_take) begin
      count_switch++;
      if ((ev_busy && ev_strobed && !ev_cal) || cancel_fold) begin
        exp_fold = 1;
        count_fold++;
        if (cancel_fold) count_cancel_fold++;
        for (int l = 0; l < M; l++) if (ev_mask[l]) work_after[l] = ev_pair[l];
      end else if (ev_busy && !ev_strobed) begin
        exp_refused = 1;
      end
      if (soft_accept || start_auto) exp_refused = 1;
      ev_busy = 0;
      cancel_fold = 0;
    end

    // Landing
    land = ev_busy && ev_strobed && ev_land == n;
    if (land) begin
      count_land += ev_cal ? 0 : 1;
      exp_landed = ev_auto;
      if (!ev_cal) for (int l = 0; l < M; l++) if (ev_mask[l]) work_after[l] = ev_pair[l];
      ev_busy = 0;
    end

    // Learners, from their state before the slot. Another event on a channel makes its learner
    // idle, and only an idle learner is armed.
    if (plan_now.switch_take || plan_now.cal_take) begin
      for (int l = 0; l < M; l++) learner[l] = IDLE;
    end else begin
      int new_step[M];
      bit new_step_valid[M];
      for (int l = 0; l < M; l++) begin
        event_on[l] = (soft_accept && stage[l] != code[mode][l]) || (start_auto && pend_mask[l]);
        new_step_valid[l] = 0;
        if (event_on[l]) begin
          int size = trend[mode][l] < 0 ? -trend[mode][l] : trend[mode][l];
          // The bound takes the step after the writes of the request edge, which this cycle carries.
          int bound_step = (step_write && step_lane == l) ? step_value : step[mode][l];
          if (learner[l] == IDLE && start_auto && !pend_acquire && settled[group_of(
                  mode, l
              )] && size <= (bound_step >> 3)) begin
            learner[l] = ARMED;
            learn_dir[l] = pend_dir[l];
            learn_trend[l] = trend[mode][l];
            count_armed++;
          end else begin
            learner[l] = IDLE;
          end
        end else if (land && ev_auto && learner[l] == ARMED) begin
          learner[l] = OBSERVE;
          learn_x0[l] = ev_pair[l] - work[mode][ref_of(mode, group_of(mode, l), ev_ref)];
          learn_count[l] = 0;
        end else if (learner[l] == OBSERVE && learn_update[l]) begin
          learn_count[l]++;
          if (learn_count[l] >= learn_period) begin
            // The observation takes off the trend that the channel had when it was armed.
            int obs = v[l] - learn_x0[l] - learn_trend[l];
            int scaled = obs >>> learn_shift;
            new_step[l] = clamp(longint'(step[mode][l]) - longint'(learn_dir[l]) * scaled,
                                LEARN_LOW, STEP_HIGH);
            new_step_valid[l] = 1;
            learner[l] = IDLE;
            count_learned++;
          end
        end
      end
      for (int l = 0; l < M; l++) if (new_step_valid[l]) step[mode][l] = new_step[l];
    end

    // Settled flags, cleared by a switch or a calibration reset
    if (plan_now.switch_take || plan_now.cal_take) begin
      settled = '0;
    end else if (learn) begin
      for (int g = 0; g < 2; g++) if (learn_groups[g]) settled[g] = learn_settled[g];
    end

    // Trend of every period of tracker updates
    if (learn && !plan_now.cal_take) begin
      for (int g = 0; g < 2; g++) begin
        if (learn_groups[g]) begin
          bit hit = period_count[mode][g] + 1 >= learn_period;
          period_count[mode][g] = hit ? 0 : period_count[mode][g] + 1;
          for (int l = 0; l < M; l++) begin
            if (group_of(mode, l) == g && hit) begin
              trend[mode][l] = v[l] - last[mode][l];
              last[mode][l]  = v[l];
            end
          end
        end
      end
    end

    // Step write, after a learned step of the same edge
    if (step_write) step[mode][step_lane] = step_value;

    // Working set of the running mode after the slot
    for (int l = 0; l < M; l++) work[mode][l] = work_after[l];

    // Switch: new mode, its codes go out
    if (plan_now.switch_take) begin
      mode = plan_now.switch_mode;
      set_port_from(mode);
      exp_update = 1;
      if (n + 1 + settle > unsettled_until) unsettled_until = n + 1 + settle;
      switch_land_slots.push_back(n + 1 + settle);
      gen_now++;
    end

    // Calibration reset
    if (plan_now.cal_take) begin
      count_cal++;
      ev_busy = 1;
      ev_cal = 1;
      ev_auto = 0;
      ev_strobed = 1;
      ev_land = n + 1 + settle;
      for (int l = 0; l < M; l++) begin
        code[mode][l] = CODE_RESET;
        step[mode][l] = STEP_RESET;
        work[mode][l] = 0;
        last[mode][l] = 0;
        trend[mode][l] = 0;
        ev_mask[l] = 0;
      end
      period_count[mode][0] = 0;
      period_count[mode][1] = 0;
      set_port_from(mode);
      exp_update = 1;
      if (ev_land > unsettled_until) unsettled_until = ev_land;
      gen_now++;
      cancel_land = -1;
      cancel_fold = 0;
    end

    // Landing slot of a cancelled event up to the slot before the calibration reset is taken
    if (cancel_land >= 0 && n >= cancel_land) begin
      if (n == cancel_land) count_cancel_run++;
      if (n > unsettled_until) unsettled_until = n;
    end

    // Skew apply or reference change
    if (plan_now.gen_step) gen_now++;

    // Event strobe, on the first slot from its ready slot with two banks free
    if (ev_busy && !ev_cal && !ev_strobed && n >= ev_ready && plan_now.event_ok) begin
      count_strobe++;
      for (int l = 0; l < M; l++) if (ev_mask[l]) code[mode][l] = ev_code[l];
      set_port_from(mode);
      exp_update = 1;
      ev_strobed = 1;
      ev_land = n + 1 + settle;
    end

    // An event starts in its own cycle for a move and in the cycle after acceptance for an
    // automatic request, and is busy from the next slot. The held pairs take the steps after the
    // writes of the request edge, which this cycle carries.
    if ((soft_accept || start_auto) && !plan_now.switch_take && !plan_now.cal_take &&
        !plan_now.cal_pending) begin
      ev_busy = 1;
      ev_cal = 0;
      ev_strobed = 0;
      ev_auto = start_auto;
      ev_ready = n + PREP;
      if (start_auto) begin
        ev_acquire = pend_acquire;
        ev_groups = pend_groups;
        ev_ref = pend_ref;
      end
      for (int l = 0; l < M; l++) begin
        if (start_auto) begin
          ev_mask[l] = pend_mask[l];
          ev_code[l] = pend_code[l];
          ev_pair[l] = clamp(
              longint'(pend_base[l]) - longint'(pend_delta[l]) * longint'(step[mode][l]),
              -SKEW_LIMIT,
              SKEW_LIMIT
          );
        end else begin
          ev_mask[l] = stage[l] != code[mode][l];
          ev_code[l] = stage[l];
          // A move uses the skews from before its slot and the steps after the writes of its
          // edge.
          ev_pair[l] = clamp(
              longint'(work_before[l]) -
                             (longint'(stage[l]) - longint'(code[mode][l])) *
                             longint'(step[mode][l]),
              -SKEW_LIMIT,
              SKEW_LIMIT
          );
        end
        ev_esq[l] = half_square(ev_pair[l]);
      end
      if (soft_accept) count_move++;
    end

    // Acceptance of the automatic request on the state after the slot. A calibration reset
    // requested in this cycle is pending after the slot and refuses it too.
    auto_ok = !freeze && req_enable && !ev_busy && !plan_next.apply_pending &&
              !plan_next.cal_pending && !plan_now.switch_take && req_gen == gen_now;
    auto_accept = auto_req && auto_ok;
    exp_accepted = auto_accept;
    exp_dropped = auto_req && !auto_ok;
    if (exp_dropped) count_dropped++;

    // An accepted automatic request keeps the channels, codes and pair operands of its request
    // cycle.
    if (auto_accept) begin
      pend_auto = 1;
      pend_acquire = req_acquire;
      pend_groups = req_groups;
      pend_ref = req_ref;
      for (int l = 0; l < M; l++) begin
        pend_mask[l]  = req_mask[l];
        pend_code[l]  = req_new[l];
        pend_base[l]  = req_from[l];
        pend_delta[l] = req_delta[l];
        pend_dir[l]   = req_dir[l];
      end
      if (req_acquire) count_acquire++;
      else count_track++;
    end

    // Write-backs stored at the next edge belong to the state after the slot.
    for (int l = 0; l < M; l++) work[mode][l] = drifted(l, work[mode][l]);
    for (int l = 0; l < M; l++) begin
      bit same = work[mode][l] == view_work[l] && code[mode][l] == view_code[l];
      if (mode != mode_after || !same) begin
        $fatal(1, "testbench: view of slot %0d after the slot differs at lane %0d", n, l);
      end
    end

    exp_unsettled   = n <= unsettled_until;
    exp_switch_land = 0;
    foreach (switch_land_slots[i]) if (switch_land_slots[i] == n) exp_switch_land = 1;
  endfunction

  // STATE AFTER A SLOT
  // Running mode, its working set and its codes after slot n, from the state before the slot and
  // the decisions of the contexts unit. Called after a requested calibration reset has cancelled
  // the busy event.
  function automatic void view_after_slot(longint n, output int m, output int work_after[M],
                                          output int code_after[M]);
    bit land = ev_busy && ev_strobed && ev_land == n && !plan_now.switch_take;
    bit strobe = ev_busy && !ev_cal && !ev_strobed && n >= ev_ready && plan_now.event_ok &&
        !plan_now.switch_take && !plan_now.cal_take;
    bit fold = plan_now.switch_take && ((ev_busy && ev_strobed && !ev_cal) || cancel_fold);
    m = plan_now.switch_take ? plan_now.switch_mode : mode;
    for (int l = 0; l < M; l++) begin
      work_after[l] = work[m][l];
      code_after[l] = code[m][l];
      // Held pairs land in the running mode, or fold into it when a switch re-enters it.
      if (m == mode && ev_mask[l] && (fold || (land && !ev_cal))) work_after[l] = ev_pair[l];
      if (strobe && ev_mask[l]) code_after[l] = ev_code[l];
      if (plan_now.cal_take) begin
        work_after[l] = 0;
        code_after[l] = CODE_RESET;
      end
      work_after[l] = drifted(l, work_after[l]);
    end
  endfunction

  // Skew of lane l after the write-back chosen for the present cycle
  function automatic int drifted(int l, int skew);
    case (drift_kind[l])
      1: begin
        int delta = drift_value[l] - skew;
        return delta == 0 ? skew : skew + delta / 4 + (delta > 0 ? 1 : -1);
      end
      2: return clamp(longint'(skew) + longint'(drift_value[l]), -SKEW_LIMIT, SKEW_LIMIT);
      3: return drift_value[l];
      default: return skew;
    endcase
  endfunction

  // STIMULUS OF ONE CYCLE
  task automatic choose_stimulus();
    move_req = 0;
    step_write = 0;
    req_acquire = 0;
    req_track = 0;
    learn = 0;
    cal_request = 0;

    if (chance(p_freeze)) freeze = !freeze;
    if (chance(5) && !ev_busy) settle = longint'(pick(1, 5));

    // Software move: some channels get a new staging code.
    if (chance(p_move)) begin
      move_req = 1;
      for (int l = 0; l < M; l++) stage[l] = chance(300) ? pick(0, CODE_TOP) : code[mode][l];
    end

    // Automatic request, acquisition or tracking
    if (chance(p_auto)) begin
      req_acquire = chance(400);
      req_track = !req_acquire;
      req_groups = mode == 1 ? 2'(pick(1, 3)) : 2'b01;
      req_gen = chance(920) ? gen_now : gen_now + 1;
      req_enable = chance(950);
      req_threshold = chance(500) ? pick(THRESHOLD_LOW, 4000) : pick(THRESHOLD_LOW, SKEW_LIMIT);
      for (int l = 0; l < M; l++) begin
        req_code[l] = chance(100) ? (chance(500) ? 0 : CODE_TOP) : pick(0, CODE_TOP);
        req_base[l] = pick(-200000, 200000);
      end
    end else if (chance(p_learn)) begin
      learn = 1;
      learn_groups = mode == 1 ? 2'(pick(1, 3)) : 2'b01;
      learn_settled = {chance(800), chance(800)};
      learn_period = pick(1, 4);
      learn_shift = pick(0, 4);
    end

    if (chance(p_step)) begin
      step_write = 1;
      step_lane  = pick(0, M - 1);
      step_value = chance(500) ? pick(STEP_LOW, 4000) : pick(STEP_LOW, STEP_HIGH);
    end

    if (chance(p_cal)) cal_request = 1;

    // EST_REF comes from the window's registers, so it never changes in the cycle of a tracker
    // update or the cycle before it.
    if (!plant && chance(4) && !learn) req_ref = pick(0, M - 1);
  endtask

  // Working set changes that stand for loop write-backs, stored at the next edge into the mode
  // running after the slot
  task automatic choose_drift();
    for (int l = 0; l < M; l++) begin
      drift_kind[l] = 0;
      if (plant) begin
        if (plant_active[l]) begin
          drift_kind[l]  = 1;
          drift_value[l] = plant_target[l];
        end
      end else if (chance(30)) begin
        drift_kind[l]  = 2;
        drift_value[l] = pick(-40, 40);
      end else if (chance(2)) begin
        drift_kind[l]  = 3;
        drift_value[l] = pick(-SKEW_LIMIT, SKEW_LIMIT);
      end
    end
  endtask

  // Working sets held still for a directed case
  task automatic no_drift();
    for (int l = 0; l < M; l++) drift_kind[l] = 0;
  endtask

  // Decisions of the contexts unit for the next slot
  task automatic plan_next_slot(longint n);
    plan_next.mode = plan_now.switch_take ? plan_now.switch_mode : plan_now.mode;
    plan_next.cal_pending = cal_request || (plan_now.cal_pending && !plan_now.cal_take);
    plan_next.event_ok = chance(p_event_ok);
    plan_next.apply_pending = plan_now.apply_pending ? !chance(100) : chance(p_apply);
    if (force_apply >= 0) plan_next.apply_pending = force_apply[0];
    plan_next.switch_take = 0;
    plan_next.switch_mode = plan_next.mode;
    plan_next.cal_take = 0;
    // A switch is at least two slots after the previous one and three after a lane map write.
    if (force_switch) begin
      plan_next.switch_take = 1;
      plan_next.switch_mode = 1 - plan_next.mode;
      last_switch = n + 1;
      force_switch = 0;
    end else if (chance(p_switch) && n + 1 >= last_switch + 2 && n + 1 >= map_change + 3) begin
      plan_next.switch_take = 1;
      plan_next.switch_mode = chance(700) ? 1 - plan_next.mode : plan_next.mode;
      last_switch = n + 1;
    end else begin
      plan_next.cal_take = plan_next.cal_pending && plan_next.event_ok;
    end
    plan_next.gen_step = !plan_next.switch_take && !plan_next.cal_take &&
        (force_gen || chance(p_gen));
    force_gen = 0;
  endtask

  // Lane map of the mode that does not run, written well ahead of any switch
  task automatic maybe_remap(longint n);
    int other = 1 - mode;
    if (chance(5) && n >= last_switch + 2 && !plan_next.switch_take && plan_next.mode == mode) begin
      int perm[M];
      foreach (perm[l]) perm[l] = l;
      perm.shuffle();
      foreach (perm[l]) map[other][l] = perm[l];
      map_change = n;
    end
  endtask

  // DRIVE
  task automatic drive();
    cmd.freeze = freeze;
    cmd.settle = SETTLE_W'(settle);
    cmd.move_req = move_req;
    cmd.step_we = step_write;
    cmd.step_lane = lane_idx_t'(step_lane);
    cmd.step_data = trim_step_t'(step_value);
    for (int l = 0; l < M; l++) cmd.stage_code[l] = trim_code_t'(stage[l]);
    for (int m = 0; m < 2; m++) for (int l = 0; l < M; l++) lane_map[m][l] = lane_idx_t'(map[m][l]);

    ctx_link.event_ok = plan_now.event_ok;
    ctx_link.switch_take = plan_now.switch_take;
    ctx_link.switch_mode = mode_e'(plan_now.switch_mode);
    ctx_link.cal_take = plan_now.cal_take;
    ctx_link.apply_pending = plan_now.apply_pending;
    ctx_link.cal_pending = plan_now.cal_pending;
    ctx_link.mode = mode_e'(plan_now.mode);
    for (int l = 0; l < M; l++) ctx_link.work_skew[l] = skew_t'(work_slot[plan_now.mode][l]);

    ctx_next.event_ok = plan_next.event_ok;
    ctx_next.switch_take = plan_next.switch_take;
    ctx_next.switch_mode = mode_e'(plan_next.switch_mode);
    ctx_next.cal_take = plan_next.cal_take;
    ctx_next.apply_pending = plan_next.apply_pending;
    ctx_next.cal_pending = plan_next.cal_pending;
    ctx_next.mode = mode_e'(plan_next.mode);
    for (int l = 0; l < M; l++) ctx_next.work_skew[l] = skew_t'(work[plan_next.mode][l]);

    gen = gen_t'(gen_now);
    auto_event = '0;
    auto_event.acquire = req_acquire;
    auto_event.track = req_track;
    auto_event.groups = req_groups;
    auto_event.gen = gen_t'(req_gen);
    auto_event.enable = req_enable;
    auto_event.est_ref = lane_idx_t'(req_ref);
    auto_event.threshold = 16'(req_threshold);
    for (int l = 0; l < M; l++) begin
      auto_event.code[l] = trim_code_t'(req_code[l]);
      auto_event.base[l] = event_base_t'(req_base[l]);
    end
    auto_event.learn = learn;
    auto_event.learn_groups = learn_groups;
    auto_event.learn_settled = learn_settled;
    auto_event.learn_period = 8'(learn_period);
    auto_event.learn_shift = 4'(learn_shift);
  endtask

  // COMPARE
  task automatic compare();
    bit port_ok = 1;
    bit code_ok = 1;
    bit step_ok = 1;
    for (int p = 0; p < M; p++) port_ok &= trim_code[p] == trim_code_t'(port[p]);
    for (int l = 0; l < M; l++) begin
      code_ok &= status.code[l] == trim_code_t'(exp_status_code[l]);
      step_ok &= status.step[l] == trim_step_t'(exp_status_step[l]);
    end
    check(trim_update == exp_update, $sformatf(
          "trim_update %0d, expected %0d", trim_update, exp_update));
    check(port_ok, "trim_code differs from the expected physical codes");
    check(code_ok, "running codes differ");
    check(step_ok, "running steps differ");
    check(status.event_pending == exp_busy, $sformatf(
          "event_pending %0d, expected %0d", status.event_pending, exp_busy));
    check(status.move_refused == exp_refused, $sformatf(
          "move_refused %0d, expected %0d", status.move_refused, exp_refused));
    check(status.rail == exp_rail && auto_status.rail == exp_rail, "rail pulse");
    check(auto_status.accepted == exp_accepted, $sformatf(
          "accepted %0d, expected %0d", auto_status.accepted, exp_accepted));
    check(auto_status.dropped == exp_dropped, $sformatf(
          "dropped %0d, expected %0d", auto_status.dropped, exp_dropped));
    check(auto_status.landed == exp_landed, "landed pulse");
    if (exp_landed) begin
      check(auto_status.landed_acquire == ev_acquire && auto_status.landed_groups == ev_groups,
            "landed event kind");
    end
    check(trim_link.land_now == exp_land_now, $sformatf(
          "land_now %0d, expected %0d", trim_link.land_now, exp_land_now));
    if (exp_land_now || exp_fold) begin
      for (int l = 0; l < M; l++) begin
        check(trim_link.land_mask[l] == (ev_mask[l] && !ev_cal), $sformatf(
              "land mask of lane %0d", l));
        if (ev_mask[l] && !ev_cal) begin
          int held_skew = $signed(trim_link.land_skew[l]);
          int held_esq = int'(trim_link.land_esq[l]);
          check(held_skew == ev_pair[l] && held_esq == ev_esq[l], $sformatf(
                "held pair of lane %0d: %0d %0d, expected %0d %0d",
                l,
                held_skew,
                held_esq,
                ev_pair[l],
                ev_esq[l]
                ));
        end
      end
    end
    check(trim_link.event_busy == exp_busy, "trim link busy");
    check(trim_link.unsettled == exp_unsettled, "unsettled flag");
    check(trim_link.switch_land == exp_switch_land, "switch landing");
    check(trim_next.event_busy == exp_next_busy, $sformatf(
          "next busy %0d, expected %0d", trim_next.event_busy, exp_next_busy));
    check(trim_next.land_now == exp_next_land, "next landing");
  endtask

  // Trace of the slots from +trace=<first slot> on, for debugging
  longint trace_from;

  task automatic trace();
    if (trace_from < 0 || slot < trace_from || slot > trace_from + 60) return;
    $display(
        "slot %0d: switch %0d cal_take %0d cal_pend %0d ok %0d | busy %0d cal %0d strobed %0d land %0d | dut land %0d busy %0d upd %0d | exp upd %0d settle %0d",
        slot, plan_now.switch_take, plan_now.cal_take, plan_now.cal_pending, plan_now.event_ok,
        ev_busy, ev_cal, ev_strobed, ev_land, trim_link.land_now, trim_link.event_busy,
        trim_update, exp_update, settle);
  endtask

  // CYCLE
  // The model takes the slot first, because the next slot's working set goes out with the slot.
  task automatic cycle_body(bit remap);
    plan_next_slot(slot);
    if (remap) maybe_remap(slot);
    work_slot = work;
    if (jump_sets) begin
      for (int l = 0; l < M; l++) begin
        drift_kind[l]  = 3;
        drift_value[l] = jump_value[l];
      end
      jump_sets = 0;
    end else if (hold_sets) begin
      no_drift();
    end else begin
      choose_drift();
    end
    model_slot(slot);
    drive();
    exp_next_busy = ev_busy && !plan_next.cal_pending;
    exp_next_land = exp_next_busy && ev_strobed && ev_land == slot + 1;
    #1;
    compare();
    trace();
    plan_now = plan_next;
    slot++;
    total_slots++;
  endtask

  task automatic cycle();
    @(negedge clk);
    choose_stimulus();
    cycle_body(1);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    freeze = 0;
    settle = 4;
    move_req = 0;
    req_acquire = 0;
    req_track = 0;
    learn = 0;
    step_write = 0;
    cal_request = 0;
    for (int m = 0; m < 2; m++) begin
      for (int l = 0; l < M; l++) begin
        map[m][l]  = l;
        work[m][l] = 0;
      end
    end
    for (int l = 0; l < M; l++) stage[l] = CODE_RESET;
    model_reset();
    plan_next = plan_now;
    work_slot = work;
    drive();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    slot  = 0;
  endtask

  // LEARNING RUN
  // Each channel has a true step within 20% of 2097. After a one-code tracking step lands, the
  // working set moves to where the tracker would take it, and the learned step must approach the
  // true step.
  task automatic learning_run(int rounds);
    p_move = 0;
    p_auto = 0;
    p_learn = 0;
    p_switch = 0;
    p_cal = 0;
    p_step = 0;
    p_event_ok = 1000;
    p_freeze = 0;
    p_apply = 0;
    p_gen = 0;
    plant = 1;
    freeze = 0;
    for (int l = 0; l < M; l++) begin
      true_step[l] =
          clamp(longint'(STEP_RESET) * longint'(pick(800, 1200)) / 1000, LEARN_LOW, STEP_HIGH);
      plant_active[l] = 0;
      work[mode][l] = 0;
    end
    repeat (20) cycle();
    for (int round = 0; round < rounds; round++) begin
      int dir[M];
      // A skew beyond the threshold on every channel but the reference
      for (int l = 1; l < M; l++) begin
        plant_target[l] = (l % 2 == 1 ? 1 : -1) * 5000;
        plant_active[l] = 1;
      end
      repeat (40) cycle();
      // Steady tracker updates, so every trend settles
      for (int k = 0; k < 8; k++) begin
        tracker_update();
        repeat (6) cycle();
      end
      // Tracking request
      for (int l = 0; l < M; l++) dir[l] = work[mode][l] > 0 ? 1 : -1;
      req_track_now();
      while (pend_auto || ev_busy) cycle();
      // The tracker closes the step error of the landing.
      for (int l = 1; l < M; l++) begin
        if (ev_mask[l]) plant_target[l] = ev_pair[l] - dir[l] * (true_step[l] - step[mode][l]);
      end
      for (int k = 0; k < 8; k++) begin
        repeat (6) cycle();
        tracker_update();
      end
      repeat (4) cycle();
    end
    plant = 0;
    begin
      int worst = 0;
      for (int l = 1; l < M; l++) begin
        int miss = step[mode][l] - true_step[l];
        if (miss < 0) miss = -miss;
        if (miss > worst) worst = miss;
      end
      $display("learning run: %0d rounds, worst learned step error %0d of about %0d", rounds,
               worst, STEP_RESET);
      check(worst <= STEP_RESET / 50, $sformatf("learned steps miss the true steps by %0d", worst));
    end
  endtask

  // SWITCH BEFORE A TRACKING REQUEST
  // A tracking request in the cycle of a switch slot is judged on the mode entered. With skews
  // beyond the threshold only in the mode left, nothing moves and nothing is dropped. With them
  // only in the mode entered, the request is dropped, because the switch makes it stale.
  task automatic switch_request_case(bit moves_in_new);
    int dropped_before = count_dropped;
    bit expect_dropped;
    p_move = 0;
    p_auto = 0;
    p_learn = 0;
    p_switch = 0;
    p_cal = 0;
    p_step = 0;
    p_event_ok = 1000;
    p_freeze = 0;
    p_apply = 0;
    p_gen = 0;
    freeze = 0;
    hold_sets = 1;
    while (pend_auto || ev_busy || plan_now.cal_pending) cycle();
    // The running mode's skews arrive as write-backs, and the other mode's are its saved context.
    for (int l = 0; l < M; l++) begin
      int skew = (l % 2 == 1 ? 1 : -1) * 6000;
      jump_value[l]   = moves_in_new ? 0 : skew;
      work[1-mode][l] = moves_in_new ? skew : 0;
    end
    jump_sets = 1;
    // No lane map write in the slots before the switch
    repeat (4) begin
      @(negedge clk);
      choose_stimulus();
      cycle_body(0);
    end

    // The switch slot, then the request in its cycle
    @(negedge clk);
    choose_stimulus();
    force_switch = 1;
    cycle_body(0);
    @(negedge clk);
    drive_track_request(2'b11);
    check(plan_now.switch_take, "directed case: no switch on the request slot");
    cycle_body(0);
    req_track = 0;
    expect_dropped = exp_dropped;
    check(expect_dropped == moves_in_new, $sformatf(
          "directed case: the model drops %0d, expected %0d", expect_dropped, moves_in_new));
    check(!exp_accepted, "directed case: a request on a switch slot is accepted");
    $display("switch before a tracking request, moves in the %s mode: dropped %0d",
             moves_in_new ? "new" : "old", count_dropped - dropped_before);
    repeat (8) cycle();
    hold_sets = 0;
  endtask

  // One tracker update of group 0 in the next cycle, period 4 and shift 1
  task automatic tracker_update();
    @(negedge clk);
    move_req = 0;
    step_write = 0;
    req_acquire = 0;
    req_track = 0;
    cal_request = 0;
    learn = 1;
    learn_groups = 2'b01;
    learn_settled = 2'b01;
    learn_period = 4;
    learn_shift = 1;
    req_ref = 0;
    cycle_body(0);
    learn = 0;
  endtask

  // A tracking request of the present generation and nothing else in this cycle
  task automatic drive_track_request(input logic [1:0] groups);
    move_req = 0;
    step_write = 0;
    learn = 0;
    cal_request = 0;
    req_acquire = 0;
    req_track = 1;
    req_groups = groups;
    req_gen = gen_now;
    req_enable = 1;
    req_ref = 0;
    req_threshold = 3146;
  endtask

  task automatic req_track_now();
    @(negedge clk);
    drive_track_request(2'b01);
    freeze = 0;
    cycle_body(0);
    check(count_track > 0, "learning run: tracking request not accepted");
    req_track = 0;
  endtask


  // DIRECTED CASES NEXT TO THE REQUEST EDGE
  // The request driven in the cycle of slot n has its request edge at n + 1, so it is judged on
  // the state after slot n.
  // Every case starts from a hardware reset and prints its own first error lines, so a case that
  // fails leaves the next one alone.
  task automatic quiet_knobs();
    @(negedge clk);
    reset_dut();
    print_budget = 8;
    p_move = 0;
    p_auto = 0;
    p_learn = 0;
    p_switch = 0;
    p_cal = 0;
    p_step = 0;
    p_event_ok = 1000;
    p_freeze = 0;
    p_apply = 0;
    p_gen = 0;
    freeze = 0;
    hold_sets = 1;
    force_apply = 0;
  endtask

  task automatic quiet_stimulus();
    move_req = 0;
    step_write = 0;
    req_acquire = 0;
    req_track = 0;
    learn = 0;
    cal_request = 0;
  endtask

  task automatic quiet_cycle();
    @(negedge clk);
    quiet_stimulus();
    cycle_body(0);
  endtask

  // Skews of 6000 with alternating signs on every lane, beyond the threshold of 3146 and still
  // beyond it after one step of 2097
  task automatic beyond_threshold();
    while (pend_auto || ev_busy || plan_now.cal_pending) quiet_cycle();
    for (int l = 0; l < M; l++) jump_value[l] = (l % 2 == 1 ? 1 : -1) * 6000;
    jump_sets = 1;
    repeat (2) quiet_cycle();
  endtask

  task automatic request_cycle(string what, bit expect_accepted);
    @(negedge clk);
    drive_track_request(2'b01);
    cycle_body(0);
    req_track = 0;
    check(exp_accepted == expect_accepted && exp_dropped == !expect_accepted, $sformatf(
          "%s: the model accepts %0d and drops %0d, expected %0d",
          what,
          exp_accepted,
          exp_dropped,
          expect_accepted
          ));
    $display("%s: accepted %0d, dropped %0d", what, auto_status.accepted, auto_status.dropped);
  endtask

  task automatic finish_case();
    force_apply = 0;
    while (pend_auto || ev_busy) quiet_cycle();
    repeat (4) quiet_cycle();
    force_apply = -1;
    hold_sets   = 0;
  endtask

  // A tracking event lands on slot n and a tracking request is driven in the cycle of slot n. The
  // landing leaves no event busy after the slot, so the request is accepted.
  task automatic landing_request_case();
    quiet_knobs();
    beyond_threshold();
    request_cycle("directed: tracking request before the landing", 1);
    while (!(ev_busy && ev_strobed && ev_land == slot)) quiet_cycle();
    request_cycle("directed: tracking request on the landing slot", 1);
    finish_case();
  endtask

  // An apply taken on slot n leaves none pending after the slot, so the request is accepted. An
  // apply that becomes pending with slot n refuses it.
  task automatic apply_request_case(bit taken);
    quiet_knobs();
    beyond_threshold();
    force_apply = taken;
    repeat (3) quiet_cycle();
    force_apply = !taken;
    request_cycle(
        taken ? "directed: tracking request on the slot that takes an apply" :
                      "directed: tracking request on the slot an apply becomes pending",
        taken);
    finish_case();
  endtask

  // A skew apply or a reference change taken on slot n starts a new generation after the slot, so
  // a request of the window's generation is dropped. One taken on slot n - 1 is seen by the window
  // already, and the request is accepted.
  task automatic generation_request_case();
    quiet_knobs();
    beyond_threshold();
    force_gen = 1;
    quiet_cycle();
    check(plan_now.gen_step, "directed case: no generation step on the request slot");
    request_cycle("directed: tracking request on the slot of a skew apply", 0);
    finish_case();
    quiet_knobs();
    beyond_threshold();
    force_gen = 1;
    quiet_cycle();
    quiet_cycle();
    request_cycle("directed: tracking request on the slot after a skew apply", 1);
    finish_case();
  endtask

  // Step writes in the request cycle and in the cycle after it complete at the request edge and at
  // the edge before it, and both count for the held pairs.
  task automatic step_write_case();
    quiet_knobs();
    beyond_threshold();
    @(negedge clk);
    drive_track_request(2'b01);
    step_write = 1;
    step_lane  = 1;
    step_value = 2500;
    cycle_body(0);
    req_track = 0;
    check(exp_accepted, "directed: tracking request with step writes not accepted");
    @(negedge clk);
    quiet_stimulus();
    step_write = 1;
    step_lane  = 2;
    step_value = 3000;
    cycle_body(0);
    step_write = 0;
    check(
        ev_busy && ev_mask[1] && ev_mask[2] && ev_pair[1] == 6000 - 2500 &&
            ev_pair[2] == -6000 + 3000,
        $sformatf(
        "directed: the model holds pairs %0d and %0d, expected 3500 and -3000",
        ev_pair[1],
        ev_pair[2]
        ));
    while (!(ev_busy && ev_strobed && ev_land == slot)) quiet_cycle();
    quiet_cycle();
    begin
      int pair_one = $signed(trim_link.land_skew[1]);
      int pair_two = $signed(trim_link.land_skew[2]);
      $display("directed: step writes at the request edge and the edge before, pairs %0d and %0d",
               pair_one, pair_two);
    end
    finish_case();
  endtask

  // A move on lane 1 is strobed and a calibration reset is requested. A switch is taken while the
  // reset still waits, on the slot from_land after the move's landing slot. The reset's first slot
  // is the switch slot, or the landing slot when the switch comes later, and it is held back up to
  // the switch.
  task automatic cancel_fold_case(int from_land);
    longint land;
    longint switch_slot;
    quiet_knobs();
    freeze = 1;
    for (int l = 0; l < M; l++) stage[l] = code[mode][l];
    stage[1] = CODE_RESET + 3;
    @(negedge clk);
    quiet_stimulus();
    move_req = 1;
    cycle_body(0);
    move_req = 0;
    while (!(ev_busy && ev_strobed)) quiet_cycle();
    land = ev_land;
    switch_slot = land + from_land;

    // Request, then the switch
    while (slot < (switch_slot < land ? switch_slot : land) - 1) quiet_cycle();
    p_event_ok = 0;
    @(negedge clk);
    quiet_stimulus();
    cal_request  = 1;
    force_switch = slot + 1 == switch_slot;
    cycle_body(0);
    while (slot < switch_slot - 1) quiet_cycle();
    p_event_ok = 1000;
    if (slot < switch_slot) begin
      force_switch = 1;
      quiet_cycle();
    end
    check(plan_now.switch_take && plan_now.cal_pending && !plan_now.cal_take, $sformatf(
          "directed: no switch with the reset waiting on slot %0d", switch_slot));
    quiet_cycle();
    check(exp_fold && plan_now.cal_pending, $sformatf(
          "directed: no fold by the switch on slot %0d, landing %0d", switch_slot, land));
    $display("directed: switch %0d slots from a cancelled landing, fold %0d", from_land,
             trim_link.land_mask[1]);
    finish_case();
  endtask

  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("trace=%d", trace_from)) trace_from = -1;
    void'($urandom(seed));
    errors = 0;
    print_budget = 30;
    checks = 0;
    total_slots = 0;
    plant = 0;
    force_switch = 0;
    force_apply = -1;
    force_gen = 0;
    p_gen = 0;
    hold_sets = 0;
    jump_sets = 0;
    reset_dut();

    // Learning with exact steps and the plant's true steps, in single-input mode
    learning_run(12);

    // A switch on the slot before a tracking request, from each mode
    for (int round = 0; round < 4; round++) switch_request_case(round[1]);

    // A landing, an apply or a step write next to the request edge
    landing_request_case();
    apply_request_case(1);
    apply_request_case(0);
    generation_request_case();
    step_write_case();
    for (int from_land = -2; from_land <= 2; from_land += 2) cancel_fold_case(from_land);
    print_budget = 30;

    // Random traffic
    p_move = 15;
    p_auto = 20;
    p_learn = 40;
    p_switch = 6;
    p_cal = 3;
    p_step = 10;
    p_event_ok = 850;
    p_freeze = 20;
    p_apply = 3;
    p_gen = 4;
    repeat (cycles) cycle();

    // Hardware reset in mid-traffic, then more traffic
    @(negedge clk);
    reset_dut();
    repeat (cycles / 4) cycle();

    $display("tic_trim_tb LANES=%0d: %0d slots, %0d checks, %0d errors", M, total_slots, checks,
             errors);
    $display("  moves %0d, acquisitions %0d, tracking %0d, dropped %0d, strobes %0d, landings %0d",
             count_move, count_acquire, count_track, count_dropped, count_strobe, count_land);
    $display("  folds %0d, switches %0d, calibration resets %0d, rails %0d, armed %0d, learned %0d",
             count_fold, count_switch, count_cal, count_rail, count_armed, count_learned);
    $display("  after a cancelling calibration reset: folds %0d, flagged landings %0d",
             count_cancel_fold, count_cancel_run);
    check(
        count_move > 20 && count_acquire > 20 && count_track > 20 && count_dropped > 20 &&
          count_land > 50 && count_fold > 2 && count_cal > 10 && count_rail > 2 &&
          count_armed > 20 && count_learned > 20 && count_cancel_fold >= 3 && count_cancel_run > 0,
        "too few events of some kind for a meaningful run");
    if (errors != 0) $fatal(1, "tic_trim_tb FAILED");
    $display("tic_trim_tb PASSED");
    $finish;
  end

endmodule
