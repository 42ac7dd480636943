// Closed-loop skew tracker on the committed window sums, one run per qualified window.
module tic_track
  import tic_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic read_point_i,  // every read point, with or without a start
    input gen_t gen_i,
    input track_req_t req_i,
    input acc_t [LANES-1:0][LAGS-1:0] msd_i,  // committed C_1 to C_3
    input acc_t [LANES-1:0] power_i,  // W2 of the decided window
    output track_result_t result_o,
    output div_req_t div_o,
    input div_resp_t div_i
);

  localparam int unsigned PAIRS = LANES / 2;  // first level of the group sums
  localparam int unsigned QUARTERS = LANES / 4;
  localparam int unsigned GROUP_QUARTERS = QUARTERS / GROUPS;
  localparam int unsigned HALF_W = ACC_W / 2;  // the sums add low and high halves apart
  localparam int unsigned HALF_SUM_W = HALF_W + LANE_W;
  localparam int unsigned TOTAL_W = ACC_W + LANE_W;  // SC_L and SP
  localparam int unsigned LENGTH_W = 6;
  localparam int unsigned DEN_BITS = 32;  // bitlen above which the sums are shifted
  localparam int unsigned KAPPA_FRAC = 17;
  localparam int unsigned KAPPA_FIT = DIV_NUM_W - KAPPA_FRAC;  // (SC_L >> sh) bits that fit
  localparam int unsigned SLOT_W = LANE_W + 1;  // 0 to K + 7
  localparam int unsigned PRIMING = 4;  // slots before channel 0 of a group
  localparam int unsigned Y_SAT = 2 ** (DIV_QUO_W - 1) - 1;
  localparam lane_idx_t MASK_SINGLE = lane_idx_t'(LANES - 1);
  localparam lane_idx_t MASK_DUAL = lane_idx_t'(HALF_LANES - 1);
  localparam logic [4:0] LATE_SHIFT = 5'd8;  // gains of 2^-8 and below

  typedef logic [HALF_SUM_W-1:0] half_sum_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [LENGTH_W-1:0] length_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic signed [DIV_QUO_W-1:0] y_t;

  typedef enum logic {
    KIND_KAPPA = 1'b0,
    KIND_Y     = 1'b1
  } kind_e;

  typedef struct packed {
    kind_e     kind;
    logic      pass;
    logic      negative;  // sign of e(m)
    lane_idx_t lane;      // channel of y, or group (bit 2) and L - 1 of kappa
  } tag_t;

  // Request
  logic busy_q;
  logic pass_q;  // toggles with every start
  logic dual_q;
  logic [GROUPS-1:0] present_q;  // groups asked for, in the mode
  track_coef_t [WEIGHTS-1:0] weight_q;
  lane_idx_t mask;

  // Late runs
  logic [GROUPS-1:0] present;
  logic [GROUPS-1:0] late;
  logic [GROUPS-1:0] take;
  logic [GROUPS-1:0] late_q;  // the run's window waits
  logic [GROUPS-1:0] take_q;  // the waiting window is taken
  logic [GROUPS-1:0] ran_q;  // the group ran at the last read point
  logic [GROUPS-1:0] waits_q;
  logic [GROUPS-1:0] update;
  gen_t gen_q;  // gen_i one cycle before
  logic gen_change;

  // Group sums
  logic [5:0] norm_valid_q;
  half_sum_t [PAIRS-1:0][LAGS:0][1:0] pair_q;  // C_1 to C_3 and P
  half_sum_t [QUARTERS-1:0][LAGS:0][1:0] quarter_q;
  half_sum_t [GROUPS-1:0][LAGS:0][1:0] group_half_q;
  total_t [GROUPS-1:0][LAGS:0] group_total_q;
  total_t [GROUPS-1:0][LAGS:0] total_q;  // of the running mode
  length_t [GROUPS-1:0] shift_q;  // sh
  length_t [GROUPS-1:0] shift1_q;  // sh1
  logic [GROUPS-1:0] nonzero_q;
  logic [GROUPS-1:0][LAGS-1:0][DIV_NUM_W-1:0] kappa_num_q;
  logic [GROUPS-1:0][DIV_DEN_W-1:0] power_den_q;  // SP >> sh
  logic [GROUPS-1:0][DIV_DEN_W-1:0] msd_den_q;  // SC_1 >> sh1
  logic [GROUPS-1:0][5:0] msd_shift_q;
  logic [GROUPS-1:0] active_q;
  logic begin_q;

  // Kappa divisions
  logic kappa_issue_q;
  logic kappa_group_q;
  logic [1:0] kappa_lag_q;
  logic [GROUPS-1:0][LAGS-1:0][DIV_QUO_W-1:0] kappa_q;
  logic [GROUPS-1:0][LAGS-1:0] kappa_ready_q;
  div_req_t kappa_op;

  // Channel stream
  logic stream_run_q;
  logic stream_group_q;
  slot_t stream_slot_q;
  logic stream_go;
  logic slot_valid;
  lane_idx_t slot_lane;
  logic slot_emit;
  lane_idx_t slot_target;

  // Divider
  logic op_valid;
  lane_idx_t op_lane;
  logic op_negative;
  logic [DIV_NUM_W-1:0] op_num;
  logic [DIV_DEN_W-1:0] op_den;
  tag_t resp_tag;
  logic resp_valid;
  logic y_valid;
  y_t y_value;

  // Result
  logic ring_done;
  skew_t [LANES-1:0] skew;
  logic [LANES-1:0][TRACK_FRAC-1:0] frac;

  function automatic length_t bitlen(total_t value);
    length_t length = '0;
    for (int unsigned b = 0; b < TOTAL_W; b++) begin
      if (value[b]) length = length_t'(b + 1);
    end
    return length;
  endfunction

  assign mask = dual_q ? MASK_DUAL : MASK_SINGLE;

  // REQUEST CAPTURE
  always_ff @(posedge clk_i) begin
    if (req_i.start) begin
      dual_q <= req_i.mode == MODE_DUAL;
      present_q <= present;
      weight_q <= req_i.weight;
    end
  end

  // LATE RUNS
  // From a gain of 2^-8 on, a run keeps y of its own window and updates from the y kept at the run
  // before, so a window is taken only when the read points before and after it run the group too.
  // Any change of the generation in between, which every restart, skew load and reference change
  // makes, drops it. The change is caught in the cycle it happens and clears ran_q and waits_q,
  // because two read points can be 2^17 slots apart, and the count can come back to its old value.
  assign present = req_i.mode == MODE_DUAL ? req_i.groups : {1'b0, req_i.groups[0]};
  assign gen_change = gen_i != gen_q;
  assign take = late & waits_q & ~{GROUPS{gen_change}};

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      late[g] = present[g] && req_i.shift[g] >= LATE_SHIFT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q   <= '0;
      late_q  <= '0;
      take_q  <= '0;
      ran_q   <= '0;
      waits_q <= '0;
    end else begin
      gen_q <= gen_i;
      if (req_i.start) begin
        late_q <= late;
        take_q <= take;
      end
      if (gen_change) begin
        ran_q   <= '0;
        waits_q <= '0;
      end else if (read_point_i) begin
        ran_q   <= req_i.start ? present : '0;
        waits_q <= req_i.start ? late & ran_q : '0;
      end else if (begin_q) begin
        waits_q <= waits_q & active_q;
      end
    end
  end

  // A late group is updated from the window that waited, any other from its own.
  assign update = take_q | (active_q & ~late_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      pass_q       <= 1'b0;
      norm_valid_q <= '0;
    end else begin
      norm_valid_q <= {norm_valid_q[4:0], req_i.start};
      if (req_i.start) begin
        busy_q <= 1'b1;
        pass_q <= !pass_q;
      end else if (ring_done) begin
        busy_q <= 1'b0;
      end
    end
  end

  // GROUP SUMS
  // SC_1, SC_2, SC_3 and SP of each group. The low and high halves of the lanes are summed apart, over
  // pairs, fours and the group, and joined after, so that only a short add sits behind the input
  // ports. Both groups are added for the single-input mode.
  function automatic half_sum_t sum4(half_sum_t [3:0] values);
    return values[0] + values[1] + values[2] + values[3];
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < PAIRS; p++) begin
      for (int unsigned k = 0; k <= LAGS; k++) begin
        acc_t first;
        acc_t second;
        first  = k < LAGS ? msd_i[2*p][k] : power_i[2*p];
        second = k < LAGS ? msd_i[2*p+1][k] : power_i[2*p+1];
        for (int unsigned h = 0; h < 2; h++) begin
          pair_q[p][k][h] <= half_sum_t'(first[h*HALF_W+:HALF_W]) +
              half_sum_t'(second[h*HALF_W+:HALF_W]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < QUARTERS; q++) begin
      for (int unsigned k = 0; k <= LAGS; k++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          quarter_q[q][k][h] <= pair_q[2*q][k][h] + pair_q[2*q+1][k][h];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned k = 0; k <= LAGS; k++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          half_sum_t [3:0] quarters;
          quarters = '0;
          for (int unsigned q = 0; q < GROUP_QUARTERS; q++) begin
            quarters[q] = quarter_q[g*GROUP_QUARTERS+q][k][h];
          end
          group_half_q[g][k][h] <= sum4(quarters);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned k = 0; k <= LAGS; k++) begin
        group_total_q[g][k] <= (total_t'(group_half_q[g][k][1]) << HALF_W) +
            total_t'(group_half_q[g][k][0]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k <= LAGS; k++) begin
      total_q[0][k] <= dual_q ? group_total_q[0][k] : group_total_q[0][k] + group_total_q[1][k];
      total_q[1][k] <= group_total_q[1][k];
    end
  end

  // sh = max(0, bitlen(SP) - 32) and sh1 = max(0, bitlen(SC_1) - 32)
  function automatic length_t excess_length(total_t value);
    length_t length = bitlen(value);
    return length > length_t'(DEN_BITS) ? length - length_t'(DEN_BITS) : '0;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      shift_q[g]   <= excess_length(total_q[g][LAGS]);
      shift1_q[g]  <= excess_length(total_q[g][0]);
      nonzero_q[g] <= total_q[g][LAGS] != '0 && total_q[g][0] != '0;
    end
  end

  // kL = min(floor(((SC_L >> sh) << 17) / (SP >> sh)), 2^26 - 1). A numerator beyond the divider's
  // width is saturated, which the divider reports as 2^26 - 1 like any quotient that does not fit.
  function automatic logic [DIV_NUM_W-1:0] kappa_num(total_t value, length_t shift);
    total_t shifted = value >> shift;
    return shifted >= (total_t'(1) << KAPPA_FIT) ? '1 : DIV_NUM_W'(shifted) << KAPPA_FRAC;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned lag = 0; lag < LAGS; lag++) begin
        kappa_num_q[g][lag] <= kappa_num(total_q[g][lag], shift_q[g]);
      end
      power_den_q[g] <= DIV_DEN_W'(total_q[g][LAGS] >> shift_q[g]);
      msd_den_q[g]   <= DIV_DEN_W'(total_q[g][0] >> shift1_q[g]);
      msd_shift_q[g] <= shift1_q[g];
    end
  end

  // ACTIVE GROUPS
  // y is found for a group that was asked for when neither SP nor SC_1 is zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      begin_q  <= 1'b0;
    end else begin
      begin_q <= norm_valid_q[5] && !req_i.start;
      if (req_i.start) begin
        active_q <= '0;
      end else if (norm_valid_q[5]) begin
        active_q <= nonzero_q & present_q;
      end
    end
  end

  // KAPPA ISSUE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kappa_issue_q <= 1'b0;
      kappa_group_q <= 1'b0;
      kappa_lag_q   <= '0;
    end else if (req_i.start) begin
      kappa_issue_q <= 1'b0;
    end else if (begin_q) begin
      kappa_issue_q <= active_q != '0;
      kappa_group_q <= !active_q[0];
      kappa_lag_q   <= '0;
    end else if (kappa_issue_q) begin
      if (kappa_lag_q != 2'(LAGS - 1)) begin
        kappa_lag_q <= kappa_lag_q + 1'b1;
      end else begin
        kappa_lag_q   <= '0;
        kappa_group_q <= 1'b1;
        kappa_issue_q <= !kappa_group_q && active_q[1];
      end
    end
  end

  always_comb begin
    kappa_op = '0;
    kappa_op.valid = kappa_issue_q;
    kappa_op.num = kappa_num_q[kappa_group_q][kappa_lag_q];
    kappa_op.den = power_den_q[kappa_group_q];
    kappa_op.tag = DIV_TAG_W'(tag_t
'{
        kind: KIND_KAPPA,
        pass: pass_q,
        negative: 1'b0,
        lane: lane_idx_t'({kappa_group_q, kappa_lag_q})
    }
    );
  end

  // RESPONSES
  // Every answer is matched by its tag, so the tracker does not depend on the divider's latency.
  assign resp_tag   = tag_t'(div_i.tag[$bits(tag_t)-1:0]);
  assign resp_valid = div_i.valid && resp_tag.pass == pass_q && busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kappa_ready_q <= '0;
    end else if (req_i.start) begin
      kappa_ready_q <= '0;
    end else if (resp_valid && resp_tag.kind == KIND_KAPPA) begin
      kappa_ready_q[resp_tag.lane[2]][resp_tag.lane[1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_valid && resp_tag.kind == KIND_KAPPA) begin
      kappa_q[resp_tag.lane[2]][resp_tag.lane[1:0]] <= div_i.quotient;
    end
  end

  // A y(m) that reaches 2^25 was sent with a saturating numerator, so only the flag is needed.
  y_t y_magnitude;
  assign y_magnitude = div_i.saturated ? y_t'(Y_SAT) : y_t'(div_i.quotient);
  assign y_valid = resp_valid && resp_tag.kind == KIND_Y;
  assign y_value = resp_tag.negative ? -y_magnitude : y_magnitude;

  // CHANNEL STREAM
  // Each group is streamed from channel K - 4 round to channel 3, K + 8 slots, so the window of
  // e(m) holds D_L(m - 1) to D_L(m + 4) and the power line holds P(c - 1) to P(c - 3).
  assign stream_go = kappa_ready_q[stream_group_q] == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_run_q   <= 1'b0;
      stream_group_q <= 1'b0;
      stream_slot_q  <= '0;
    end else if (req_i.start) begin
      stream_run_q <= 1'b0;
    end else if (begin_q) begin
      stream_run_q   <= active_q != '0;
      stream_group_q <= !active_q[0];
      stream_slot_q  <= '0;
    end else if (stream_run_q && stream_go) begin
      if (stream_slot_q != slot_t'(mask) + slot_t'(2 * PRIMING)) begin
        stream_slot_q <= stream_slot_q + 1'b1;
      end else begin
        stream_slot_q  <= '0;
        stream_group_q <= 1'b1;
        stream_run_q   <= !stream_group_q && active_q[1];
      end
    end
  end

  assign slot_valid = stream_run_q && stream_go;
  assign slot_lane = group_lane(
      dual_q, stream_group_q, lane_idx_t'(stream_slot_q - slot_t'(PRIMING)) & mask
  );
  assign slot_emit = slot_valid && stream_slot_q >= slot_t'(2 * PRIMING);
  assign slot_target = group_lane(
      dual_q, stream_group_q, lane_idx_t'(stream_slot_q - slot_t'(2 * PRIMING))
  );

  tic_track_error u_error (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .msd_i        (msd_i),
      .power_i      (power_i),
      .dual_i       (dual_q),
      .weight_i     (weight_q),
      .kappa_i      (kappa_q),
      .shift_i      (msd_shift_q),
      .den_i        (msd_den_q),
      .slot_valid_i (slot_valid),
      .slot_group_i (stream_group_q),
      .slot_lane_i  (slot_lane),
      .slot_emit_i  (slot_emit),
      .slot_target_i(slot_target),
      .op_valid_o   (op_valid),
      .op_lane_o    (op_lane),
      .op_negative_o(op_negative),
      .op_num_o     (op_num),
      .op_den_o     (op_den)
  );

  // DIVIDER REQUESTS
  // The kappa divisions are over before the first channel is streamed, so the two never meet.
  always_comb begin
    if (kappa_issue_q) begin
      div_o = kappa_op;
    end else begin
      div_o = '0;
      div_o.valid = op_valid;
      div_o.num = op_num;
      div_o.den = op_den;
      div_o.tag = DIV_TAG_W'(tag_t
'{kind: KIND_Y, pass: pass_q, negative: op_negative, lane: op_lane}
      );
    end
  end

  // RING SOLVE AND UPDATE
  tic_track_ring u_ring (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (req_i.start),
      .mode_i    (req_i.mode),
      .filter_i  (req_i.filter),
      .shift_i   (req_i.shift),
      .skew_i    (req_i.skew),
      .frac_i    (req_i.frac),
      .late_i    (late),
      .take_i    (take),
      .begin_i   (begin_q),
      .groups_i  (update),
      .measured_i(active_q),
      .y_valid_i (y_valid),
      .y_lane_i  (resp_tag.lane),
      .y_i       (y_value),
      .done_o    (ring_done),
      .skew_o    (skew),
      .frac_o    (frac)
  );

  always_comb begin
    result_o       = '0;
    result_o.done  = ring_done && busy_q;
    result_o.valid = update;
    result_o.skew  = skew;
    result_o.frac  = frac;
  end

  // Only the tag bits of this unit are used.
  logic unused_tag;
  assign unused_tag = ^{div_i.tag};

  if (GROUP_QUARTERS > 4) begin : gen_group_too_large
    $error("tic_track: the group sums take at most 16 lanes per group");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_TRACK_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `TIC_TRACK_ASSERT(a_start_known, !$isunknown(req_i.start))
  `TIC_TRACK_ASSERT(a_start_when_idle, req_i.start |-> !busy_q || result_o.done)
  // Committed state read as it stood at the read point
  `TIC_TRACK_ASSERT(a_state_stable_while_busy, busy_q && !result_o.done |-> $stable
                                               ({msd_i, power_i}))
  // Late runs
  `TIC_TRACK_ASSERT(a_start_at_read_point, req_i.start |-> read_point_i)
  // A window of an old generation does not run, so no run starts on a generation change.
  `TIC_TRACK_ASSERT(a_start_in_generation, req_i.start |-> !gen_change)
  `TIC_TRACK_ASSERT(a_change_drops, gen_change |=> waits_q == '0 && ran_q == '0)
  // A window is taken only between two read points that run its group.
  `TIC_TRACK_ASSERT(a_wait_after_run, read_point_i |=> (waits_q & ~$past(ran_q)) == '0)
  `TIC_TRACK_ASSERT(a_take_after_run, req_i.start |-> (take & ~ran_q) == '0)
  `TIC_TRACK_ASSERT(a_take_late, (take_q & ~late_q) == '0)
  `TIC_TRACK_ASSERT(a_wait_measured, begin_q |=> (waits_q & ~active_q) == '0)
  `TIC_TRACK_ASSERT(a_update_asked, result_o.done |-> (result_o.valid & ~present_q) == '0)
  `TIC_TRACK_ASSERT(a_response_known, !$isunknown(div_i.valid))
  `TIC_TRACK_ASSERT(a_kappa_before_stream, kappa_issue_q |-> !op_valid)
  `TIC_TRACK_ASSERT(a_done_pulse, result_o.done |=> !result_o.done)
  `TIC_TRACK_ASSERT(a_request_known, !$isunknown(div_o.valid))
  `TIC_TRACK_ASSERT(a_y_below_saturation,
                    y_valid && !div_i.saturated |-> !div_i.quotient[DIV_QUO_W-1])

  `undef TIC_TRACK_ASSERT
`endif

endmodule
