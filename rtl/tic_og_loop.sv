// Offset and gain loop updates of the groups that qualified, one lane per cycle.
module tic_og_loop
  import tic_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  og_run_t    run_i,
    input  coef_set_t  work_i,
    input  og_state_t  state_i,
    output og_result_t result_o
);

`ifndef SYNTHESIS
  `define TIC_OG_LOOP_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  // SCHEDULE
  // Count 0 is the cycle after the run. The group sums take one pass over the lanes, the group
  // scalars two cycles, and the updates a second pass through LANE_STAGES stages.
  localparam int unsigned SCALAR_COUNT = LANES + 1;
  localparam int unsigned LANE_COUNT = LANES + 3;
  localparam int unsigned LANE_STAGES = 7;
  localparam int unsigned LAST_COUNT = LANE_COUNT + LANES - 1 + LANE_STAGES;
  localparam int unsigned PHASE_W = $clog2(LAST_COUNT + 1);

  // FORMATS
  localparam int unsigned LEAK_LOG2 = ACC_FRAC - 4;  // leakage of 2^-4 of the group mean
  localparam int unsigned LEAK_SHIFT_MAX = LEAK_LOG2 - (LANE_W - 1);
  localparam int unsigned GAIN_NORM = ACC_FRAC + GAIN_FRAC - 1;  // 33
  localparam int unsigned SUM_A_W = ACC_W + LANE_W;
  localparam int unsigned SUM_O_W = OFFSET_W + LANE_W;
  localparam int unsigned SUM_G_W = GAIN_W + LANE_W;
  localparam int unsigned LEAK_O_W = SUM_O_W + LEAK_SHIFT_MAX;
  localparam int unsigned LEAK_G_W = SUM_G_W + LEAK_SHIFT_MAX;
  localparam int unsigned DEV_W = ACC_W + 1;  // e(c) and f(c)
  localparam int unsigned DO_W = DEV_W + 1;
  localparam int unsigned OFFSET_SUM_W = DO_W - ACC_FRAC + 2;
  localparam int unsigned Q_W = DEV_W + GAIN_NORM;
  localparam int unsigned Q_SAT_W = GAIN_NORM + 3;  // exact, see below
  localparam int unsigned DG_W = Q_SAT_W + 2;
  localparam int unsigned DG_CLAMP_W = GAIN_NORM + 2;
  localparam int unsigned GAIN_SUM_W = GAIN_NORM - ACC_FRAC + 2;
  localparam int unsigned LEAD_W = $clog2(ACC_W);

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic signed [DEV_W-1:0] dev_t;
  typedef logic signed [Q_SAT_W-1:0] q_sat_t;
  typedef logic signed [DG_CLAMP_W-1:0] dg_clamp_t;
  typedef logic signed [OFFSET_SUM_W-1:0] offset_sum_t;
  typedef logic signed [GAIN_SUM_W-1:0] gain_sum_t;
  typedef logic signed [SUM_A_W-1:0] sum_mean_t;
  typedef logic signed [SUM_O_W-1:0] sum_offset_t;
  typedef logic signed [SUM_G_W-1:0] sum_gain_t;
  typedef logic signed [LEAK_O_W-1:0] leak_offset_t;
  typedef logic signed [LEAK_G_W-1:0] leak_gain_t;

  localparam q_sat_t Q_SAT_MAX = {1'b0, {(Q_SAT_W - 1) {1'b1}}};
  localparam q_sat_t Q_SAT_MIN = {1'b1, {(Q_SAT_W - 1) {1'b0}}};
  localparam dg_clamp_t DG_MAX = dg_clamp_t'(1) <<< GAIN_NORM;
  localparam dg_clamp_t DG_MIN = -DG_MAX;
  localparam offset_sum_t OFFSET_MAX = offset_sum_t'((1 << (OFFSET_W - 1)) - 1);
  localparam offset_sum_t OFFSET_MIN = -offset_sum_t'(1 << (OFFSET_W - 1));
  localparam gain_sum_t GAIN_MAX = gain_sum_t'((1 << (GAIN_W - 1)) - 1);
  localparam gain_sum_t GAIN_MIN = -gain_sum_t'(1 << (GAIN_W - 1));

  // Round-to-nearest-even carry of x / 2^16: above half, or exactly half with an odd quotient
  function automatic logic round_even(input logic [ACC_FRAC:0] low);
    return low[ACC_FRAC-1] && (low[ACC_FRAC] || |low[ACC_FRAC-2:0]);
  endfunction

  // CONTROL
  logic                      busy_q;
  phase_t                    count_q;
  logic                      dual_q;
  logic    [GROUPS-1:0]      groups_q;
  logic    [       3:0]      offset_shift_q;
  logic    [GROUPS-1:0][3:0] gain_shift_q;
  offset_t [ LANES-1:0]      work_offset_q;
  gain_t   [ LANES-1:0]      work_gain_q;
  logic    [       2:0]      kappa;
  logic    [       3:0]      leak_shift;
  logic                      sum_issue;
  logic                      lane_issue;
  logic    [LANE_W-1:0]      lane_index;

  assign kappa = dual_q ? 3'(LANE_W - 1) : 3'(LANE_W);
  assign leak_shift = 4'(LEAK_LOG2) - 4'(kappa);
  assign sum_issue = busy_q && count_q < phase_t'(LANES);
  assign lane_issue = busy_q && count_q >= phase_t'(LANE_COUNT) &&
      count_q < phase_t'(LANE_COUNT + LANES);
  assign lane_index = sum_issue ? count_q[LANE_W-1:0] : LANE_W'(count_q - phase_t'(LANE_COUNT));

  // The working set is sampled in the run cycle, the read point.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      count_q        <= '0;
      dual_q         <= 1'b0;
      groups_q       <= '0;
      offset_shift_q <= '0;
      gain_shift_q   <= '0;
    end else if (run_i.run) begin
      busy_q         <= 1'b1;
      count_q        <= '0;
      dual_q         <= run_i.mode == MODE_DUAL;
      groups_q       <= run_i.groups;
      offset_shift_q <= run_i.offset_shift;
      gain_shift_q   <= run_i.gain_shift;
    end else if (busy_q) begin
      busy_q  <= count_q != phase_t'(LAST_COUNT);
      count_q <= count_q + phase_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i.run) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        work_offset_q[lane] <= work_i[lane].offset;
        work_gain_q[lane]   <= work_i[lane].gain;
      end
    end
  end

  // LANE SELECT
  // Both passes read the committed state and the sampled working set through one multiplexer.
  acc_signed_t              pick_mean_q;
  acc_t                     pick_power_q;
  offset_t                  pick_offset_q;
  gain_t                    pick_gain_q;
  logic                     pick_group_q;
  logic                     pick_sum_q;
  logic                     pick_lane_q;
  logic        [LANE_W-1:0] pick_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_sum_q  <= 1'b0;
      pick_lane_q <= 1'b0;
    end else begin
      pick_sum_q  <= sum_issue;
      pick_lane_q <= lane_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_mean_q   <= state_i.mean[lane_index];
    pick_power_q  <= state_i.power[lane_index];
    pick_offset_q <= work_offset_q[lane_index];
    pick_gain_q   <= work_gain_q[lane_index];
    pick_group_q  <= dual_q && lane_index[LANE_W-1];
    pick_index_q  <= lane_index;
  end

  // GROUP SUMS
  sum_mean_t   [GROUPS-1:0]              sum_mean_q;
  logic        [GROUPS-1:0][SUM_A_W-1:0] sum_power_q;
  sum_offset_t [GROUPS-1:0]              sum_offset_q;
  sum_gain_t   [GROUPS-1:0]              sum_gain_q;

  always_ff @(posedge clk_i) begin
    if (run_i.run) begin
      sum_mean_q   <= '0;
      sum_power_q  <= '0;
      sum_offset_q <= '0;
      sum_gain_q   <= '0;
    end else if (pick_sum_q) begin
      sum_mean_q[pick_group_q]   <= sum_mean_q[pick_group_q] + SUM_A_W'(pick_mean_q);
      sum_power_q[pick_group_q]  <= sum_power_q[pick_group_q] + SUM_A_W'(pick_power_q);
      sum_offset_q[pick_group_q] <= sum_offset_q[pick_group_q] + SUM_O_W'(pick_offset_q);
      sum_gain_q[pick_group_q]   <= sum_gain_q[pick_group_q] + SUM_G_W'(pick_gain_q);
    end
  end

  // GROUP SCALARS
  // Mean of A, mean power Pm, both leakage terms, then the leading one of Pm.
  acc_signed_t  [GROUPS-1:0]              mean_avg_q;
  acc_t         [GROUPS-1:0]              power_avg_q;
  leak_offset_t [GROUPS-1:0]              leak_offset_q;
  leak_gain_t   [GROUPS-1:0]              leak_gain_q;
  logic         [GROUPS-1:0][        5:0] norm_shift_q;  // lambda + GAIN_SHIFT
  logic         [GROUPS-1:0]              power_zero_q;
  sum_mean_t    [GROUPS-1:0]              mean_avg_wide;
  logic         [GROUPS-1:0][SUM_A_W-1:0] power_avg_wide;
  logic         [GROUPS-1:0][ LEAD_W-1:0] lead;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      mean_avg_wide[group]  = sum_mean_q[group] >>> kappa;
      power_avg_wide[group] = sum_power_q[group] >> kappa;
      lead[group]           = '0;
      for (int unsigned position = 0; position < ACC_W; position++) begin
        if (power_avg_q[group][position]) begin
          lead[group] = LEAD_W'(position);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q && count_q == phase_t'(SCALAR_COUNT)) begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        mean_avg_q[group]    <= mean_avg_wide[group][ACC_W-1:0];
        power_avg_q[group]   <= power_avg_wide[group][ACC_W-1:0];
        leak_offset_q[group] <= leak_offset_t'(sum_offset_q[group]) <<< leak_shift;
        leak_gain_q[group]   <= leak_gain_t'(sum_gain_q[group]) <<< leak_shift;
      end
    end
    if (busy_q && count_q == phase_t'(SCALAR_COUNT + 1)) begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        norm_shift_q[group] <= lead[group] + 6'(gain_shift_q[group]);
        power_zero_q[group] <= power_avg_q[group] == '0;
      end
    end
  end

  // LANE UPDATES
  logic        [LANE_STAGES-2:0]             stage_valid_q;
  logic        [LANE_STAGES-2:0]             stage_group_q;
  logic        [LANE_STAGES-2:0][LANE_W-1:0] stage_index_q;
  offset_t     [            2:0]             stage_offset_q;
  gain_t       [LANE_STAGES-2:0]             stage_gain_q;
  dev_t                                      mean_dev_q;  // e(c)
  dev_t                                      power_dev_q;  // f(c)
  dev_t                                      mean_dev_scaled_q;
  logic signed [        Q_W-1:0]             power_dev_scaled_q;  // q(c)
  logic signed [        Q_W-1:0]             power_dev_scaled;
  logic signed [       DO_W-1:0]             offset_delta_q;  // do(c)
  q_sat_t                                    power_dev_sat_q;
  logic signed [       DG_W-1:0]             gain_delta_q;
  offset_sum_t                               offset_sum_q;
  logic signed [       DG_W-1:0]             gain_delta;
  dg_clamp_t                                 gain_delta_clamp_q;  // dg(c)
  offset_t                                   offset_new_q;
  gain_sum_t                                 gain_sum_q;

  // f 2^33 >>> (lambda + GAIN_SHIFT) is f >>> h for h >= 0 and f << -h otherwise.
  assign power_dev_scaled = $signed(
      {power_dev_q, {GAIN_NORM{1'b0}}}
  ) >>> norm_shift_q[stage_group_q[0]];
  assign gain_delta = -DG_W'(power_dev_sat_q) - DG_W'(leak_gain_q[stage_group_q[2]]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[LANE_STAGES-3:0], pick_lane_q};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_group_q <= {stage_group_q[LANE_STAGES-3:0], pick_group_q};
    stage_index_q <= {stage_index_q[LANE_STAGES-3:0], pick_index_q};
    stage_offset_q <= {stage_offset_q[1:0], pick_offset_q};
    stage_gain_q <= {stage_gain_q[LANE_STAGES-3:0], pick_gain_q};

    // Deviations from the group means
    mean_dev_q <= dev_t'(pick_mean_q) - dev_t'(mean_avg_q[pick_group_q]);
    power_dev_q <= $signed({1'b0, pick_power_q}) - $signed({1'b0, power_avg_q[pick_group_q]});

    // Loop gains
    mean_dev_scaled_q <= mean_dev_q >>> offset_shift_q;
    power_dev_scaled_q <= power_dev_scaled;

    // Leakage. q(c) is held within +-2^35, which leaves dg(c) unchanged, because the leakage is
    // below 2^31 and dg(c) is clamped to +-2^33.
    offset_delta_q <= DO_W'(mean_dev_scaled_q) - DO_W'(leak_offset_q[stage_group_q[1]]);
    if (power_dev_scaled_q > Q_W'(Q_SAT_MAX)) begin
      power_dev_sat_q <= Q_SAT_MAX;
    end else if (power_dev_scaled_q < Q_W'(Q_SAT_MIN)) begin
      power_dev_sat_q <= Q_SAT_MIN;
    end else begin
      power_dev_sat_q <= power_dev_scaled_q[Q_SAT_W-1:0];
    end

    // Offset rounding, gain delta
    offset_sum_q <= offset_sum_t'(stage_offset_q[2]) + offset_sum_t'($signed(
        offset_delta_q[DO_W-1:ACC_FRAC]
    )) + offset_sum_t'(round_even(
        offset_delta_q[ACC_FRAC:0]
    ));
    gain_delta_q <= gain_delta;

    // Offset clamp, gain delta clamp
    if (offset_sum_q > OFFSET_MAX) begin
      offset_new_q <= OFFSET_MAX[OFFSET_W-1:0];
    end else if (offset_sum_q < OFFSET_MIN) begin
      offset_new_q <= OFFSET_MIN[OFFSET_W-1:0];
    end else begin
      offset_new_q <= offset_sum_q[OFFSET_W-1:0];
    end
    if (gain_delta_q > DG_W'(DG_MAX)) begin
      gain_delta_clamp_q <= DG_MAX;
    end else if (gain_delta_q < DG_W'(DG_MIN)) begin
      gain_delta_clamp_q <= DG_MIN;
    end else begin
      gain_delta_clamp_q <= gain_delta_q[DG_CLAMP_W-1:0];
    end

    // Gain rounding
    gain_sum_q <= gain_sum_t'(stage_gain_q[4]) + gain_sum_t'($signed(
        gain_delta_clamp_q[DG_CLAMP_W-1:ACC_FRAC]
    )) + gain_sum_t'(round_even(
        gain_delta_clamp_q[ACC_FRAC:0]
    ));
  end

  // RESULT
  // Cleared at the run, so lanes of the groups that did not run read 0.
  og_result_t result_q;
  offset_t    offset_new_delay_q;
  gain_t      gain_new;

  always_comb begin
    if (power_zero_q[stage_group_q[LANE_STAGES-2]]) begin
      gain_new = stage_gain_q[LANE_STAGES-2];
    end else if (gain_sum_q > GAIN_MAX) begin
      gain_new = GAIN_MAX[GAIN_W-1:0];
    end else if (gain_sum_q < GAIN_MIN) begin
      gain_new = GAIN_MIN[GAIN_W-1:0];
    end else begin
      gain_new = gain_sum_q[GAIN_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    offset_new_delay_q <= offset_new_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (run_i.run) begin
      result_q <= '0;
    end else if (stage_valid_q[LANE_STAGES-2] && groups_q[stage_group_q[LANE_STAGES-2]]) begin
      result_q.valid[stage_index_q[LANE_STAGES-2]]  <= 1'b1;
      result_q.offset[stage_index_q[LANE_STAGES-2]] <= offset_new_delay_q;
      result_q.gain[stage_index_q[LANE_STAGES-2]]   <= gain_new;
    end
  end

  assign result_o = result_q;

  // UNUSED
  logic unused_work;
  logic unused_sums;
  always_comb begin
    unused_work = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      unused_work ^= ^{work_i[lane].skew, work_i[lane].esq};
    end
  end
  assign unused_sums = ^{
    mean_avg_wide[0][SUM_A_W-1:ACC_W],
    mean_avg_wide[1][SUM_A_W-1:ACC_W],
    power_avg_wide[0][SUM_A_W-1:ACC_W],
    power_avg_wide[1][SUM_A_W-1:ACC_W],
    offset_delta_q[ACC_FRAC-1:0],
    gain_delta_clamp_q[ACC_FRAC-1:0]
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  // Results must stand from edge E + CAL_WRITE - 8 with the run in the cycle after E + CAL_DECIDE.
  if (CAL_DECIDE + 2 + LAST_COUNT > CAL_WRITE - 8) begin : gen_schedule_error
    $error("tic_og_loop schedule does not fit before CAL_WRITE");
  end

  `TIC_OG_LOOP_ASSERT(a_run_idle, run_i.run |-> !busy_q)
  `TIC_OG_LOOP_ASSERT(a_result_held, !busy_q && !run_i.run |=> $stable(result_o))
  `TIC_OG_LOOP_ASSERT(
      a_group_means_fit,
      busy_q && count_q == phase_t'(SCALAR_COUNT) |-> $signed(mean_avg_wide[0][SUM_A_W-1:ACC_W-1])
      inside {0, -1} && $signed(mean_avg_wide[1][SUM_A_W-1:ACC_W-1])
      inside {0, -1} && power_avg_wide[0] >> ACC_W == '0 && power_avg_wide[1] >> ACC_W == '0)
`endif

`ifndef SYNTHESIS
  `undef TIC_OG_LOOP_ASSERT
`endif

endmodule
