// Acquisition pass of eq. (9) and (13), owner of the square root and divider shared with the tracker.
module tic_solve
  import tic_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  solve_req_t    req_i,
    input  msd_state_t    msd_i,
    output solve_result_t result_o,
    input  div_req_t      track_div_i,
    output div_resp_t     track_div_o
);

  localparam int unsigned ROOT_W = ACC_W / 2;
  localparam int unsigned PREFIX_W = ROOT_W + LANE_W;  // Q(m) and B
  localparam int unsigned NOISE_W = ACC_W + 1;  // saturated, so that v < 0 stays visible
  localparam int unsigned EXCESS_W = ACC_W + 2;  // v before the clamp
  localparam int unsigned TOTAL_W = EST_W + 1;  // t = d + s
  localparam int unsigned WORK_W = PREFIX_W > TOTAL_W ? PREFIX_W : TOTAL_W;
  localparam int unsigned MOVE_W = TRIM_W + 1;  // code' - code
  localparam int unsigned PRODUCT_W = MOVE_W + STEP_W + 1;
  localparam int unsigned HELD_W = TOTAL_W + 1;  // t - (code' - code) step
  localparam int unsigned LANE_COUNT_W = LANE_W + 1;
  localparam int unsigned SIGMA_W = 32;
  localparam int unsigned SHIFT_SINGLE = LANE_W + SKEW_FRAC;  // K 2^20 as a shift
  localparam int unsigned SHIFT_DUAL = LANE_W - 1 + SKEW_FRAC;
  localparam int unsigned ROOT_TAG_W = LANE_W + 1;
  localparam lane_idx_t MASK_SINGLE = lane_idx_t'(LANES - 1);
  localparam lane_idx_t MASK_DUAL = lane_idx_t'(HALF_LANES - 1);
  localparam logic [DIV_QUO_W-1:0] CODE_TOP = DIV_QUO_W'(TRIM_MAX);
  localparam logic signed [HELD_W-1:0] HELD_MAX = HELD_W'(SKEW_MAX);
  localparam logic signed [HELD_W-1:0] HELD_MIN = HELD_W'(SKEW_MIN);
  localparam logic signed [TOTAL_W-1:0] BASE_TOP = TOTAL_W'(2 ** (BASE_W - 1) - 1);
  localparam logic signed [TOTAL_W-1:0] BASE_BOTTOM = TOTAL_W'(-(2 ** (BASE_W - 1)));

  typedef logic [PREFIX_W-1:0] prefix_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic [WORK_W-1:0] work_t;
  typedef logic signed [MOVE_W-1:0] move_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [HELD_W-1:0] held_t;
  typedef logic [LANE_COUNT_W-1:0] lane_count_t;
  typedef logic [STEP_W-2:0] half_step_t;

  typedef enum logic [1:0] {
    PHASE_IDLE   = 2'd0,
    PHASE_ROOT   = 2'd1,  // square roots issued and summed
    PHASE_DIVIDE = 2'd2,  // estimates, then codes, on the divider
    PHASE_DONE   = 2'd3
  } phase_e;

  typedef enum logic {
    BATCH_SKEW = 1'b0,  // s(m)
    BATCH_CODE = 1'b1   // n(m)
  } batch_e;

  // Position in the issue order, channels ref + 1 round to ref of each group in turn
  typedef struct packed {
    logic      group;
    lane_idx_t index;
  } cursor_t;

  typedef struct packed {
    logic      pass;
    batch_e    batch;
    lane_idx_t lane;
  } div_tag_t;

  // REQUEST
  phase_e phase_q;
  logic pass_q;  // toggles with every start, so that late answers are dropped
  logic dual_q;
  logic [GROUPS-1:0] groups_q;
  lane_idx_t ref_q;
  logic [NOISE_W-1:0] noise_q;
  skew_t [LANES-1:0] skew_q;
  trim_code_t [LANES-1:0] code_q;
  trim_step_t [LANES-1:0] step_q;
  lane_idx_t mask;
  logic [GROUPS-1:0] present;

  // Square roots
  cursor_t root_cursor_q;
  logic root_issue_q;
  logic feed_valid_q;
  lane_idx_t feed_lane_q;
  acc_t feed_msd_q;
  logic sqrt_valid_q;
  logic [ROOT_TAG_W-1:0] sqrt_tag_q;
  acc_t sqrt_radicand_q;
  logic root_out_valid;
  logic [ROOT_W-1:0] root;
  logic [ROOT_TAG_W-1:0] root_tag;
  logic root_valid;
  lane_idx_t root_lane;
  lane_count_t roots_left_q;
  lane_count_t clamps_q;
  prefix_t [GROUPS-1:0] prefix_q;
  prefix_t [GROUPS-1:0] sum_q;  // B of each group
  logic roots_done;
  logic [GROUPS-1:0] solvable;

  // Divider
  cursor_t div_cursor_q;
  batch_e div_batch_q;
  logic div_issue_q;
  div_req_t issue_q;
  logic load;
  div_req_t next_op;
  lane_idx_t next_lane;
  logic next_group;
  logic next_ready;
  logic div_last_group;
  logic div_last_index;
  div_req_t div_req;
  div_resp_t div_resp;
  logic div_owner;
  div_tag_t resp_tag;
  logic solve_resp;
  logic [GROUPS-1:0] solved_q;  // B is not zero
  lane_count_t codes_left_q;

  // Per-channel work
  work_t [LANES-1:0] work_q;  // Q(m), then abs(t) + floor(step / 2), unused at the reference
  total_t [LANES-1:0] total_q;  // t(m)
  logic [LANES-1:0] ready_q;  // work_q holds the code numerator

  // Estimate steps
  logic est_valid_q;
  lane_idx_t est_lane_q;
  estimate_t est_skew_q;
  skew_t est_fine_q;
  half_step_t est_half_q;
  logic split_valid_q;
  lane_idx_t split_lane_q;
  total_t split_total_q;
  half_step_t split_half_q;
  work_t code_num;

  // Code steps
  trim_code_t resp_code;
  logic resp_negative;
  trim_code_t moved_code;
  logic moved_rail;
  logic move_valid_q;
  lane_idx_t move_lane_q;
  trim_code_t move_code_q;
  move_t move_q;
  logic move_rail_q;
  total_t move_total_q;
  trim_step_t move_step_q;
  logic held_valid_q;
  lane_idx_t held_lane_q;
  trim_code_t held_code_q;
  logic held_rail_q;
  total_t held_total_q;
  product_t held_product_q;
  logic check_valid_q;
  lane_idx_t check_lane_q;
  trim_code_t check_code_q;
  logic check_rail_q;
  total_t check_total_q;
  held_t check_held_q;
  logic check_group;

  // Result
  estimate_t [LANES-1:0] estimate_q;
  trim_code_t [LANES-1:0] new_code_q;
  event_base_t [LANES-1:0] base_q;
  logic [GROUPS-1:0] range_q;
  logic [GROUPS-1:0] rail_q;
  logic done_q;

  // GROUP GEOMETRY
  function automatic lane_idx_t lane_of(logic dual, lane_idx_t reference, cursor_t cursor);
    lane_idx_t lane_mask = dual ? MASK_DUAL : MASK_SINGLE;
    lane_idx_t channel = (reference + lane_idx_t'(1) + cursor.index) & lane_mask;
    return dual && cursor.group ? channel | lane_idx_t'(HALF_LANES) : channel;
  endfunction

  // j(m) = (m - ref) mod K
  function automatic lane_idx_t offset_of(logic dual, lane_idx_t reference, lane_idx_t lane);
    lane_idx_t lane_mask = dual ? MASK_DUAL : MASK_SINGLE;
    return (lane - reference) & lane_mask;
  endfunction

  assign mask    = dual_q ? MASK_DUAL : MASK_SINGLE;
  assign present = dual_q ? groups_q : {1'b0, groups_q[0]};

  // REQUEST CAPTURE
  // sigma^2 is per sample, so the noise term 2 sigma^2 is scaled to the 2^b block sum or to the 2^16
  // scale of the recursion.
  function automatic logic [NOISE_W-1:0] noise_of(logic recursive, logic [4:0] block_log2,
                                                  logic [SIGMA_W-1:0] sigma2);
    logic [5:0] shift = recursive ? 6'(ACC_FRAC + 1) : 6'(block_log2) + 6'd1;
    logic [NOISE_W+SIGMA_W-1:0] wide = (NOISE_W + SIGMA_W)'(sigma2) << shift;
    return wide[NOISE_W+SIGMA_W-1:NOISE_W] != '0 ? '1 : wide[NOISE_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (req_i.start) begin
      dual_q   <= req_i.mode == MODE_DUAL;
      groups_q <= req_i.groups;
      ref_q    <= req_i.est_ref & (req_i.mode == MODE_DUAL ? MASK_DUAL : MASK_SINGLE);
      noise_q  <= noise_of(req_i.recursive, req_i.block_log2, req_i.sigma2);
      skew_q   <= req_i.skew;
      code_q   <= req_i.code;
      step_q   <= req_i.step;
    end
  end

  // PHASES
  assign roots_done = phase_q == PHASE_ROOT && !root_issue_q && roots_left_q == '0;
  assign solvable   = present & {sum_q[1] != '0, sum_q[0] != '0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_IDLE;
      pass_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (req_i.start) begin
        phase_q <= PHASE_ROOT;
        pass_q  <= !pass_q;
      end else begin
        unique case (phase_q)
          PHASE_ROOT: begin
            if (roots_done) begin
              phase_q <= PHASE_DIVIDE;
            end
          end
          PHASE_DIVIDE: begin
            if (!div_issue_q && codes_left_q == '0) begin
              phase_q <= PHASE_DONE;
            end
          end
          PHASE_DONE: begin
            phase_q <= PHASE_IDLE;
            done_q  <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // ROOT ISSUE
  // Each group is walked from the channel after the reference round to the reference, so the running
  // sum of the roots is Q(m) and its last value is B.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_issue_q  <= 1'b0;
      root_cursor_q <= '0;
      feed_valid_q  <= 1'b0;
      sqrt_valid_q  <= 1'b0;
    end else begin
      feed_valid_q <= root_issue_q && !req_i.start;
      sqrt_valid_q <= feed_valid_q && !req_i.start;
      if (req_i.start) begin
        root_issue_q        <= req_i.mode == MODE_DUAL ? req_i.groups != '0 : req_i.groups[0];
        root_cursor_q.group <= req_i.mode == MODE_DUAL && !req_i.groups[0];
        root_cursor_q.index <= '0;
      end else if (root_issue_q) begin
        if (root_cursor_q.index == mask) begin
          root_cursor_q.index <= '0;
          root_cursor_q.group <= 1'b1;
          root_issue_q        <= dual_q && !root_cursor_q.group && groups_q[1];
        end else begin
          root_cursor_q.index <= root_cursor_q.index + 1'b1;
        end
      end
    end
  end

  // NOISE TERM AND CLAMP
  // C_1 is read one channel per cycle after the start and is not held here. tic_msd presents C as
  // the last decision left it, which no clear or restart changes before the next decision.
  logic signed [EXCESS_W-1:0] excess;

  always_ff @(posedge clk_i) begin
    feed_lane_q <= lane_of(dual_q, ref_q, root_cursor_q);
    feed_msd_q  <= msd_i.msd[lane_of(dual_q, ref_q, root_cursor_q)][0];
  end

  assign excess = EXCESS_W'(feed_msd_q) - EXCESS_W'(noise_q);

  always_ff @(posedge clk_i) begin
    sqrt_tag_q      <= {pass_q, feed_lane_q};
    sqrt_radicand_q <= excess[EXCESS_W-1] ? '0 : ACC_W'(excess);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamps_q <= '0;
    end else if (req_i.start) begin
      clamps_q <= '0;
    end else if (feed_valid_q && excess[EXCESS_W-1]) begin
      clamps_q <= clamps_q + 1'b1;
    end
  end

  tic_sqrt #(
      .RADICAND_W(ACC_W),
      .TAG_W     (ROOT_TAG_W)
  ) u_sqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (sqrt_valid_q),
      .radicand_i(sqrt_radicand_q),
      .tag_i     (sqrt_tag_q),
      .valid_o   (root_out_valid),
      .root_o    (root),
      .tag_o     (root_tag)
  );

  // ROOT SUMS
  logic    root_group;
  prefix_t root_prefix;
  logic    root_is_ref;

  assign root_valid  = root_out_valid && root_tag[LANE_W] == pass_q;
  assign root_lane   = root_tag[LANE_W-1:0];
  assign root_group  = lane_group(mode_e'(dual_q), int'(root_lane));
  assign root_prefix = prefix_q[root_group] + PREFIX_W'(root);
  assign root_is_ref = (root_lane & mask) == ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      roots_left_q <= '0;
    end else if (req_i.start) begin
      if (req_i.mode == MODE_DUAL) begin
        roots_left_q <= (lane_count_t'(req_i.groups[0]) + lane_count_t'(req_i.groups[1])) *
            lane_count_t'(HALF_LANES);
      end else begin
        roots_left_q <= req_i.groups[0] ? lane_count_t'(LANES) : '0;
      end
    end else if (root_valid) begin
      roots_left_q <= roots_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i.start) begin
      prefix_q <= '0;
      sum_q    <= '0;
    end else if (root_valid) begin
      prefix_q[root_group] <= root_prefix;
      if (root_is_ref) begin
        sum_q[root_group] <= root_prefix;
      end
    end
  end

  // DIVIDER ISSUE
  // The K - 1 channels other than the reference of every solved group are divided twice, first for
  // s(m) and then for n(m). The tracker has the divider whenever it asks, because its port has no
  // back-pressure, so the next operation waits in issue_q meanwhile.
  assign div_last_group = !dual_q || div_cursor_q.group || !solved_q[1];
  assign div_last_index = div_cursor_q.index == mask - lane_idx_t'(1);
  assign next_lane      = lane_of(dual_q, ref_q, div_cursor_q);
  assign next_group     = lane_group(mode_e'(dual_q), int'(next_lane));
  assign next_ready     = div_batch_q == BATCH_SKEW || ready_q[next_lane];
  assign load           = !issue_q.valid || !track_div_i.valid;

  always_comb begin
    next_op       = '0;
    next_op.valid = div_issue_q && next_ready;
    next_op.tag   = DIV_TAG_W'({pass_q, div_batch_q, next_lane});
    if (div_batch_q == BATCH_SKEW) begin
      next_op.num = (DIV_NUM_W'(work_q[next_lane]) << (dual_q ? SHIFT_DUAL : SHIFT_SINGLE)) +
          DIV_NUM_W'(sum_q[next_group] >> 1);
      next_op.den = DIV_DEN_W'(sum_q[next_group]);
    end else begin
      next_op.num = DIV_NUM_W'(work_q[next_lane]);
      next_op.den = DIV_DEN_W'(step_q[next_lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_issue_q  <= 1'b0;
      div_cursor_q <= '0;
      div_batch_q  <= BATCH_SKEW;
      solved_q     <= '0;
      issue_q      <= '0;
    end else if (req_i.start) begin
      div_issue_q <= 1'b0;
      solved_q    <= '0;
      issue_q     <= '0;
    end else if (roots_done) begin
      div_issue_q        <= solvable != '0;
      solved_q           <= solvable;
      div_batch_q        <= BATCH_SKEW;
      div_cursor_q.group <= dual_q && !solvable[0];
      div_cursor_q.index <= '0;
    end else if (load) begin
      issue_q <= next_op;
      if (next_op.valid) begin
        if (!div_last_index) begin
          div_cursor_q.index <= div_cursor_q.index + 1'b1;
        end else if (!div_last_group) begin
          div_cursor_q.index <= '0;
          div_cursor_q.group <= 1'b1;
        end else begin
          div_cursor_q.index <= '0;
          div_cursor_q.group <= dual_q && !solved_q[0];
          div_batch_q        <= BATCH_CODE;
          div_issue_q        <= div_batch_q == BATCH_SKEW;
        end
      end
    end
  end

  assign div_req = track_div_i.valid ? track_div_i : issue_q;

  tic_div #(
      .USER_W(1)
  ) u_div (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (div_req),
      .user_i(track_div_i.valid),
      .resp_o(div_resp),
      .user_o(div_owner)
  );

  always_comb begin
    track_div_o       = div_resp;
    track_div_o.valid = div_resp.valid && div_owner;
  end

  assign resp_tag   = div_tag_t'(div_resp.tag);
  assign solve_resp = div_resp.valid && !div_owner && resp_tag.pass == pass_q;

  // ESTIMATES
  // s(m) = q - j(m) 2^20, then t = d + s and the code numerator abs(t) + floor(step / 2).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_valid_q   <= 1'b0;
      split_valid_q <= 1'b0;
    end else begin
      est_valid_q   <= solve_resp && resp_tag.batch == BATCH_SKEW && !req_i.start;
      split_valid_q <= est_valid_q && !req_i.start;
    end
  end

  always_ff @(posedge clk_i) begin
    est_lane_q <= resp_tag.lane;
    est_skew_q <= estimate_t'(div_resp.quotient) - (estimate_t'(offset_of(
        dual_q, ref_q, resp_tag.lane
    )) <<< SKEW_FRAC);
    est_fine_q <= skew_q[resp_tag.lane];
    est_half_q <= step_q[resp_tag.lane][STEP_W-1:1];
    split_lane_q <= est_lane_q;
    split_total_q <= total_t'(est_skew_q) + total_t'(est_fine_q);
    split_half_q <= est_half_q;
  end

  // abs(t) enters as the ones' complement and a carry.
  total_t split_inverted;
  assign split_inverted = ~split_total_q;
  assign code_num = split_total_q[TOTAL_W-1] ?
      work_t'(split_inverted) + work_t'(split_half_q) + work_t'(1) :
      work_t'(split_total_q) + work_t'(split_half_q);

  // CODES
  // n = sign(t) floor((abs(t) + floor(step / 2)) / step), code' = clamp(code + n, 0, 127) and the held
  // d' = t - (code' - code) step, which sets the range flag when it lies beyond the digital range.
  assign resp_code = code_q[resp_tag.lane];
  assign resp_negative = total_q[resp_tag.lane][TOTAL_W-1];

  always_comb begin
    if (resp_negative) begin
      moved_rail = div_resp.quotient > DIV_QUO_W'(resp_code);
      moved_code = moved_rail ? '0 : resp_code - trim_code_t'(div_resp.quotient);
    end else begin
      moved_rail = div_resp.quotient > CODE_TOP - DIV_QUO_W'(resp_code);
      moved_code = moved_rail ? TRIM_MAX : resp_code + trim_code_t'(div_resp.quotient);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q  <= 1'b0;
      held_valid_q  <= 1'b0;
      check_valid_q <= 1'b0;
    end else begin
      move_valid_q  <= solve_resp && resp_tag.batch == BATCH_CODE && !req_i.start;
      held_valid_q  <= move_valid_q && !req_i.start;
      check_valid_q <= held_valid_q && !req_i.start;
    end
  end

  always_ff @(posedge clk_i) begin
    move_lane_q    <= resp_tag.lane;
    move_code_q    <= moved_code;
    move_q         <= move_t'(moved_code) - move_t'(resp_code);
    move_rail_q    <= moved_rail;
    move_total_q   <= total_q[resp_tag.lane];
    move_step_q    <= step_q[resp_tag.lane];
    held_lane_q    <= move_lane_q;
    held_code_q    <= move_code_q;
    held_rail_q    <= move_rail_q;
    held_total_q   <= move_total_q;
    held_product_q <= product_t'(move_q) * $signed({1'b0, move_step_q});
    check_lane_q   <= held_lane_q;
    check_code_q   <= held_code_q;
    check_rail_q   <= held_rail_q;
    check_total_q  <= held_total_q;
    check_held_q   <= held_t'(held_total_q) - held_t'(held_product_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      codes_left_q <= '0;
    end else if (req_i.start) begin
      codes_left_q <= '0;
    end else if (roots_done) begin
      codes_left_q <= (lane_count_t'(solvable[0]) + lane_count_t'(solvable[1])) *
          (dual_q ? lane_count_t'(HALF_LANES - 1) : lane_count_t'(LANES - 1));
    end else if (check_valid_q) begin
      codes_left_q <= codes_left_q - 1'b1;
    end
  end

  // CHANNEL STORE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else if (req_i.start) begin
      ready_q <= '0;
    end else if (split_valid_q) begin
      ready_q[split_lane_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_valid) begin
      work_q[root_lane] <= work_t'(root_prefix);
    end
    if (split_valid_q) begin
      work_q[split_lane_q]  <= code_num;
      total_q[split_lane_q] <= split_total_q;
    end
  end

  // RESULT
  function automatic event_base_t base_of(total_t total);
    event_base_t base;
    if (total > BASE_TOP) begin
      base = event_base_t'(BASE_TOP);
    end else if (total < BASE_BOTTOM) begin
      base = event_base_t'(BASE_BOTTOM);
    end else begin
      base = event_base_t'(total);
    end
    return base;
  endfunction

  assign check_group = lane_group(mode_e'(dual_q), int'(check_lane_q));

  always_ff @(posedge clk_i) begin
    if (req_i.start) begin
      estimate_q <= '0;
      new_code_q <= req_i.code;
      for (int unsigned l = 0; l < LANES; l++) begin
        base_q[l] <= event_base_t'(req_i.skew[l]);
      end
      range_q <= '0;
      rail_q  <= '0;
    end else begin
      if (est_valid_q) begin
        estimate_q[est_lane_q] <= est_skew_q;
      end
      if (check_valid_q) begin
        new_code_q[check_lane_q] <= check_code_q;
        base_q[check_lane_q]     <= base_of(check_total_q);
        if (check_rail_q || check_held_q > HELD_MAX || check_held_q < HELD_MIN) begin
          range_q[check_group] <= 1'b1;
        end
        if (check_rail_q) begin
          rail_q[check_group] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    result_o          = '0;
    result_o.done     = done_q;
    result_o.valid    = solved_q;
    result_o.estimate = estimate_q;
    result_o.code     = new_code_q;
    result_o.base     = base_q;
    result_o.range    = range_q;
    result_o.rail     = rail_q;
    result_o.clamps   = clamps_q;
  end

  // Only the lag-1 MSDs enter eq. (9).
  logic unused_msd;
  always_comb begin
    unused_msd = ^{msd_i.count, msd_i.valid};
    for (int unsigned l = 0; l < LANES; l++) begin
      unused_msd ^= ^msd_i.msd[l][LAGS-1:1];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_SOLVE_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  localparam int unsigned DIV_LATENCY = DIV_QUO_W / 2 + 1;  // as in tic_div

  acc_t [LANES-1:0] msd_lag1;
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      msd_lag1[l] = msd_i.msd[l][0];
    end
  end

  // Tracker requests of the last DIV_LATENCY cycles
  typedef struct packed {
    logic                 valid;
    logic [DIV_TAG_W-1:0] tag;
  } track_asked_t;

  track_asked_t [DIV_LATENCY-1:0] track_asked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_asked_q <= '0;
    end else begin
      track_asked_q <= {
        track_asked_q[DIV_LATENCY-2:0],
        track_asked_t'{valid: track_div_i.valid, tag: track_div_i.tag}
      };
    end
  end

  logic track_answer_asked;
  assign track_answer_asked = track_asked_q[DIV_LATENCY-1].valid &&
      track_div_o.tag == track_asked_q[DIV_LATENCY-1].tag;

  `TIC_SOLVE_ASSERT(a_start_known, !$isunknown(req_i.start))
  // C_1 read as it stood at the read point
  `TIC_SOLVE_ASSERT(a_msd_stable_in_roots, root_issue_q |-> $stable(msd_lag1))
  `TIC_SOLVE_ASSERT(a_start_when_idle, req_i.start |-> phase_q == PHASE_IDLE)
  `TIC_SOLVE_ASSERT(a_track_request_known, !$isunknown(track_div_i.valid))
  `TIC_SOLVE_ASSERT(a_done_known, !$isunknown(result_o.done))
  `TIC_SOLVE_ASSERT(a_done_pulse, result_o.done |=> !result_o.done)
  `TIC_SOLVE_ASSERT(a_held_op_stable, issue_q.valid && track_div_i.valid |=> $stable(issue_q))
  `TIC_SOLVE_ASSERT(a_roots_in_order, root_valid |-> phase_q == PHASE_ROOT && roots_left_q != '0)
  `TIC_SOLVE_ASSERT(a_codes_counted, check_valid_q |-> codes_left_q != '0)
  `TIC_SOLVE_ASSERT(a_estimate_fits,
                    solve_resp && resp_tag.batch == BATCH_SKEW |-> !div_resp.saturated)
  `TIC_SOLVE_ASSERT(a_answer_in_divide, solve_resp |-> phase_q == PHASE_DIVIDE)
  `TIC_SOLVE_ASSERT(a_track_answered, track_div_i.valid |-> ##(DIV_LATENCY) track_div_o.valid)
  `TIC_SOLVE_ASSERT(a_track_answer_asked, track_div_o.valid |-> track_answer_asked)
  `TIC_SOLVE_ASSERT(a_ready_before_issue,
                    next_op.valid && div_batch_q == BATCH_CODE |-> ready_q[next_lane])

  `undef TIC_SOLVE_ASSERT
`endif

endmodule
