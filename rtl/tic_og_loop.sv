// Offset and gain loop updates from the held window sums, one lane per cycle.
module tic_og_loop
  import tic_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  og_run_t    run_i,
    input  coef_set_t  work_i,
    input  og_win_t    sums_i,
    output og_result_t result_o
);

`ifndef SYNTHESIS
  `define TIC_OG_LOOP_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  // SCHEDULE
  // Count 0 is the cycle after the run. The first pass over the lanes sums each group, the group
  // scalars follow in four cycles, and the second pass takes every lane through the stages below,
  // stage k of a lane issued on count c being registered at the end of count c + k.
  //   0 pick, 1 M1 and M2, 2 e and the low half of f, 3 e ro and f, 4 do and f rg,
  //   5 q and the low half of X, 6 q saturated and X, 7 low half of -dg, 8 -dg, 9 -dg clamped,
  //   10 low half of Y, 11 Y.
  // Offsets are written from stage 6 and gains from stage 11, each in the next cycle.
  localparam int unsigned TOTAL_COUNT = LANES + 1;
  localparam int unsigned SCALE_COUNT = LANES + 2;
  localparam int unsigned MEAN_COUNT = LANES + 3;
  localparam int unsigned NORM_COUNT = LANES + 4;
  localparam int unsigned LIMIT_COUNT = LANES + 5;
  localparam int unsigned LANE_COUNT = LANES + 2;
  localparam int unsigned LANE_STAGES = 12;
  localparam int unsigned LAST_COUNT = LANE_COUNT + LANES + LANE_STAGES - 1;
  localparam int unsigned PHASE_W = $clog2(LAST_COUNT + 1);

  localparam int unsigned ST_PICK = 0;
  localparam int unsigned ST_SCALE = 1;
  localparam int unsigned ST_DEV = 2;
  localparam int unsigned ST_SCALE_OFFSET = 3;
  localparam int unsigned ST_LOOP_GAIN = 4;
  localparam int unsigned ST_SAT = 6;
  localparam int unsigned ST_LEAK = 8;
  localparam int unsigned ST_CLAMP = 9;
  localparam int unsigned ST_GAIN_SUM = 11;

  // FORMATS
  localparam int unsigned UP_W = 5;  // 16 - nu
  localparam int unsigned SCALE_MAX = ACC_FRAC;
  localparam int unsigned M1_W = SAMPLE_W + ACC_FRAC;  // M1(c) and its group mean
  localparam int unsigned M2_W = WIN_POWER_W;  // M2(c) and Pm
  localparam int unsigned SUM1_W = WIN_MEAN_W + LANE_W;
  localparam int unsigned SUM2_W = WIN_POWER_W + LANE_W;
  localparam int unsigned SUM1_LOW_W = SUM1_W / 2;
  localparam int unsigned SUM2_LOW_W = SUM2_W / 2;
  localparam int unsigned SCALED1_W = M1_W + LANE_W;
  localparam int unsigned SCALED2_W = M2_W + LANE_W;
  localparam int unsigned SUM_OFFSET_W = OFFSET_W + LANE_W;
  localparam int unsigned SUM_GAIN_W = GAIN_W + LANE_W;
  localparam int unsigned LEAK_LOG2 = ACC_FRAC - 4;  // leakage of 2^-4 of the group mean
  localparam int unsigned LEAK_SHIFT_MAX = LEAK_LOG2 - (LANE_W - 1);
  localparam int unsigned LEAK_OFFSET_W = SUM_OFFSET_W + LEAK_SHIFT_MAX;
  localparam int unsigned LEAK_GAIN_W = SUM_GAIN_W + LEAK_SHIFT_MAX;
  localparam int unsigned LEAD_W = $clog2(M2_W);
  localparam int unsigned NORM_W = 7;  // h + 33
  localparam int unsigned GAIN_LIMIT_BASE = 6;  // keeps q(c) within +-2^27, a gain step of 2^-7
  localparam int unsigned E_W = M1_W + 1;
  localparam int unsigned F_W = M2_W + 1;
  localparam int unsigned F_LOW_W = WIN_POWER_LOW_W;
  localparam int unsigned GAIN_NORM = ACC_FRAC + GAIN_FRAC - 1;  // 33
  localparam int unsigned MEAN_PROD_W = E_W + OG_SCALE_W;  // e ro
  localparam int unsigned POWER_PROD_W = F_W + OG_SCALE_W;  // f rg
  localparam int unsigned Q_W = POWER_PROD_W + GAIN_NORM;
  localparam int unsigned Q_SAT_W = GAIN_NORM + 2;
  localparam int unsigned GAIN_NEG_W = Q_SAT_W + 1;  // q + leakage, that is -dg(c)
  localparam int unsigned GAIN_NEG_LOW_W = GAIN_NEG_W / 2;
  localparam int unsigned GAIN_CLAMP_W = GAIN_NORM + 1;  // -dg(c) clamped to +-2^32
  localparam int unsigned SPLIT_W = OG_FRAC_W;  // low half of X(c) and Y(c)
  localparam int unsigned BASE_OFFSET_W = OFFSET_W + OG_FRAC_W;
  localparam int unsigned BASE_LEAK_W = BASE_OFFSET_W + 1;
  localparam int unsigned OFFSET_SUM_W = E_W + 1;
  localparam int unsigned BASE_GAIN_W = GAIN_W + OG_FRAC_W;
  localparam int unsigned GAIN_SUM_W = GAIN_CLAMP_W + 1;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [UP_W-1:0] up_t;
  typedef logic signed [M1_W-1:0] m1_t;
  typedef logic [M2_W-1:0] m2_t;
  typedef logic signed [SUM1_W-1:0] sum1_t;
  typedef logic signed [SUM1_W-SUM1_LOW_W-1:0] sum1_high_t;
  typedef logic signed [SCALED1_W-1:0] scaled1_t;
  typedef logic signed [SUM1_W+SCALE_MAX-1:0] scaled1_wide_t;
  typedef logic signed [SUM_OFFSET_W-1:0] sum_offset_t;
  typedef logic signed [SUM_GAIN_W-1:0] sum_gain_t;
  typedef logic signed [LEAK_OFFSET_W-1:0] leak_offset_t;
  typedef logic signed [LEAK_GAIN_W-1:0] leak_gain_t;
  typedef logic signed [BASE_OFFSET_W-1:0] base_offset_t;
  typedef logic signed [BASE_GAIN_W-1:0] base_gain_t;
  typedef logic signed [OFFSET_SUM_W-1:0] offset_sum_t;
  typedef logic signed [GAIN_SUM_W-1:0] gain_sum_t;
  typedef logic signed [GAIN_NEG_W-1:0] gain_neg_t;
  typedef logic signed [GAIN_CLAMP_W-1:0] gain_clamp_t;
  typedef logic signed [Q_SAT_W-1:0] q_sat_t;

  // X(c) and Y(c) are kept as X + 2^15 and Y + 2^15, so the rounded value is the upper part and
  // the fraction is the lower 16 bits with the top bit inverted.
  localparam offset_sum_t OFFSET_SUM_MAX =
      offset_sum_t'(((1 << (OFFSET_W - 1)) - 1) * (1 << OG_FRAC_W) + (1 << (OG_FRAC_W - 1)));
  localparam offset_sum_t OFFSET_SUM_MIN =
      -offset_sum_t'((1 << (OFFSET_W - 1 + OG_FRAC_W)) - (1 << (OG_FRAC_W - 1)));
  localparam gain_sum_t GAIN_SUM_MAX =
      (gain_sum_t'(1) <<< (GAIN_W - 1 + OG_FRAC_W)) - gain_sum_t'(1 << (OG_FRAC_W - 1));
  localparam gain_sum_t GAIN_SUM_MIN =
      -(gain_sum_t'(1) <<< (GAIN_W - 1 + OG_FRAC_W)) + gain_sum_t'(1 << (OG_FRAC_W - 1));
  localparam q_sat_t Q_SAT_MAX = {1'b0, {(Q_SAT_W - 1) {1'b1}}};
  localparam q_sat_t Q_SAT_MIN = {1'b1, {(Q_SAT_W - 1) {1'b0}}};
  localparam gain_clamp_t GAIN_CLAMP_MAX = gain_clamp_t'(1) <<< (GAIN_NORM - 1);
  localparam gain_clamp_t GAIN_CLAMP_MIN = -GAIN_CLAMP_MAX;

  // CONTROL
  logic                   busy_q;
  phase_t                 count_q;
  logic                   dual_q;
  logic      [GROUPS-1:0] groups_q;
  og_shift_t [GROUPS-1:0] offset_shift_q;
  og_shift_t [GROUPS-1:0] gain_shift_q;
  og_scale_t [GROUPS-1:0] offset_scale_q;
  og_scale_t [GROUPS-1:0] gain_scale_q;
  up_t       [GROUPS-1:0] up_q;
  offset_t   [ LANES-1:0] work_offset_q;
  gain_t     [ LANES-1:0] work_gain_q;
  og_frac_t  [ LANES-1:0] offset_frac_q;
  og_frac_t  [ LANES-1:0] gain_frac_q;
  up_t       [GROUPS-1:0] up;
  logic      [       2:0] kappa;
  logic      [       3:0] leak_shift;
  logic                   sum_issue;
  logic                   lane_issue;
  logic      [LANE_W-1:0] lane_index;

  assign kappa = dual_q ? 3'(LANE_W - 1) : 3'(LANE_W);
  assign leak_shift = 4'(LEAK_LOG2) - 4'(kappa);
  assign sum_issue = busy_q && count_q < phase_t'(LANES);
  assign lane_issue = busy_q && count_q >= phase_t'(LANE_COUNT) &&
      count_q < phase_t'(LANE_COUNT + LANES);
  assign lane_index = sum_issue ? count_q[LANE_W-1:0] : LANE_W'(count_q - phase_t'(LANE_COUNT));

  // nu = bitlen(N - 1) and the scale 2^(16 - nu) of each group, from N of the held window
  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      win_count_t below;
      below = sums_i.count[group] - win_count_t'(1);
      up[group] = up_t'(SCALE_MAX);
      for (int unsigned bit_index = 0; bit_index < WIN_COUNT_W; bit_index++) begin
        if (below[bit_index]) begin
          up[group] = up_t'(SCALE_MAX - 1 - bit_index);
        end
      end
      if (sums_i.count[group] == '0) begin
        up[group] = up_t'(SCALE_MAX);
      end
    end
  end

  // The working set, the fractions and the scales are sampled in the run cycle, the read point.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      count_q        <= '0;
      dual_q         <= 1'b0;
      groups_q       <= '0;
      offset_shift_q <= '0;
      gain_shift_q   <= '0;
      offset_scale_q <= '0;
      gain_scale_q   <= '0;
      up_q           <= '0;
    end else if (run_i.run) begin
      busy_q         <= 1'b1;
      count_q        <= '0;
      dual_q         <= run_i.mode == MODE_DUAL;
      groups_q       <= run_i.groups;
      offset_shift_q <= run_i.offset_shift;
      gain_shift_q   <= run_i.gain_shift;
      offset_scale_q <= run_i.offset_scale;
      gain_scale_q   <= run_i.gain_scale;
      up_q           <= up;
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
      offset_frac_q <= run_i.offset_frac;
      gain_frac_q   <= run_i.gain_frac;
    end
  end

  // LANE SELECT
  // Both passes read the held sums and the sampled values through one multiplexer.
  win_mean_sum_t                                pick_mean_q;  // W1(c)
  win_power_sum_t                               pick_power_q;  // W2(c)
  base_offset_t                                 pick_base_offset_q;
  base_gain_t                                   pick_base_gain_q;
  logic                                         pick_sum_q;
  logic           [LANE_STAGES-1:0]             stage_valid_q;
  logic           [LANE_STAGES-1:0]             stage_group_q;
  logic           [LANE_STAGES-1:0][LANE_W-1:0] stage_index_q;
  logic                                         issue_group;

  assign issue_group = dual_q && lane_index[LANE_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_sum_q    <= 1'b0;
      stage_valid_q <= '0;
    end else begin
      pick_sum_q    <= sum_issue;
      stage_valid_q <= {stage_valid_q[LANE_STAGES-2:0], lane_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pick_mean_q <= sums_i.mean[lane_index];
    pick_power_q <= sums_i.power[lane_index];
    stage_group_q <= {stage_group_q[LANE_STAGES-2:0], issue_group};
    stage_index_q <= {stage_index_q[LANE_STAGES-2:0], lane_index};

    // o 2^16 + fo + 2^15 and g 2^16 + fg + 2^15
    pick_base_offset_q <= {
      work_offset_q[lane_index],
      ~offset_frac_q[lane_index][OG_FRAC_W-1],
      offset_frac_q[lane_index][OG_FRAC_W-2:0]
    };
    pick_base_gain_q <= {
      work_gain_q[lane_index],
      ~gain_frac_q[lane_index][OG_FRAC_W-1],
      gain_frac_q[lane_index][OG_FRAC_W-2:0]
    };
  end

  // GROUP SUMS
  // Two short adders each, with the carry of the low half added one lane later.
  logic        [  GROUPS-1:0][       SUM1_LOW_W-1:0] sum_mean_low_q;
  sum1_high_t  [  GROUPS-1:0]                        sum_mean_high_q;
  logic        [  GROUPS-1:0]                        sum_mean_carry_q;
  logic        [  GROUPS-1:0][       SUM2_LOW_W-1:0] sum_power_low_q;
  logic        [  GROUPS-1:0][SUM2_W-SUM2_LOW_W-1:0] sum_power_high_q;
  logic        [  GROUPS-1:0]                        sum_power_carry_q;
  sum_offset_t [  GROUPS-1:0]                        sum_offset_q;
  sum_gain_t   [  GROUPS-1:0]                        sum_gain_q;
  logic        [  GROUPS-1:0][      WIN_POWER_W-1:0] power_max_q;
  logic        [  GROUPS-1:0][      WIN_POWER_W-1:0] power_min_q;
  logic        [SUM1_LOW_W:0]                        mean_low_next;
  logic        [SUM2_LOW_W:0]                        power_low_next;

  assign mean_low_next = {1'b0, sum_mean_low_q[stage_group_q[ST_PICK]]} +
      {1'b0, pick_mean_q[SUM1_LOW_W-1:0]};
  assign power_low_next = {1'b0, sum_power_low_q[stage_group_q[ST_PICK]]} +
      {1'b0, pick_power_q[SUM2_LOW_W-1:0]};

  always_ff @(posedge clk_i) begin
    if (run_i.run) begin
      sum_mean_low_q    <= '0;
      sum_mean_high_q   <= '0;
      sum_mean_carry_q  <= '0;
      sum_power_low_q   <= '0;
      sum_power_high_q  <= '0;
      sum_power_carry_q <= '0;
      sum_offset_q      <= '0;
      sum_gain_q        <= '0;
      power_max_q       <= '0;
      power_min_q       <= '1;
    end else if (pick_sum_q) begin
      if (pick_power_q > power_max_q[stage_group_q[ST_PICK]]) begin
        power_max_q[stage_group_q[ST_PICK]] <= pick_power_q;
      end
      if (pick_power_q < power_min_q[stage_group_q[ST_PICK]]) begin
        power_min_q[stage_group_q[ST_PICK]] <= pick_power_q;
      end
      sum_mean_low_q[stage_group_q[ST_PICK]] <= mean_low_next[SUM1_LOW_W-1:0];
      sum_mean_carry_q[stage_group_q[ST_PICK]] <= mean_low_next[SUM1_LOW_W];
      sum_mean_high_q[stage_group_q[ST_PICK]] <= sum_mean_high_q[stage_group_q[ST_PICK]] +
          (SUM1_W - SUM1_LOW_W)'($signed(
          pick_mean_q[WIN_MEAN_W-1:SUM1_LOW_W]
      )) + (SUM1_W - SUM1_LOW_W)'(sum_mean_carry_q[stage_group_q[ST_PICK]]);
      sum_power_low_q[stage_group_q[ST_PICK]] <= power_low_next[SUM2_LOW_W-1:0];
      sum_power_carry_q[stage_group_q[ST_PICK]] <= power_low_next[SUM2_LOW_W];
      sum_power_high_q[stage_group_q[ST_PICK]] <= sum_power_high_q[stage_group_q[ST_PICK]] +
          (SUM2_W - SUM2_LOW_W)'(pick_power_q[WIN_POWER_W-1:SUM2_LOW_W]) +
          (SUM2_W - SUM2_LOW_W)'(sum_power_carry_q[stage_group_q[ST_PICK]]);
    end
    if (pick_sum_q) begin
      sum_offset_q[stage_group_q[ST_PICK]] <= sum_offset_q[stage_group_q[ST_PICK]] +
          SUM_OFFSET_W'($signed(
          pick_base_offset_q[BASE_OFFSET_W-1:OG_FRAC_W]
      ));
      sum_gain_q[stage_group_q[ST_PICK]] <= sum_gain_q[stage_group_q[ST_PICK]] + SUM_GAIN_W'($signed(
          pick_base_gain_q[BASE_GAIN_W-1:OG_FRAC_W]
      ));
    end
  end

  // GROUP SCALARS
  // Totals, then the sums of M1 and M2, then their group means and the leakage terms, then the
  // leading one of Pm.
  sum1_t         [GROUPS-1:0]                       total_mean_q;
  logic          [GROUPS-1:0][          SUM2_W-1:0] total_power_q;
  scaled1_t      [GROUPS-1:0]                       scaled_mean_q;
  logic          [GROUPS-1:0][       SCALED2_W-1:0] scaled_power_q;
  m1_t           [GROUPS-1:0]                       mean_avg_q;
  m2_t           [GROUPS-1:0]                       power_avg_q;  // Pm
  leak_offset_t  [GROUPS-1:0]                       leak_offset_q;
  leak_gain_t    [GROUPS-1:0]                       leak_gain_q;
  logic          [GROUPS-1:0][          NORM_W-1:0] norm_shift_q;  // h + 33
  m2_t           [GROUPS-1:0]                       scaled_max_q;
  m2_t           [GROUPS-1:0]                       scaled_min_q;
  m2_t           [GROUPS-1:0]                       dev_above_q;  // largest M2(c) - Pm
  m2_t           [GROUPS-1:0]                       dev_below_q;  // largest Pm - M2(c)
  logic          [GROUPS-1:0][          NORM_W-1:0] limit_shift;  // bitlen(D) + 6
  logic          [GROUPS-1:0]                       power_zero_q;
  scaled1_wide_t [GROUPS-1:0]                       scaled_mean_wide;
  logic          [GROUPS-1:0][SUM2_W+SCALE_MAX-1:0] scaled_power_wide;
  scaled1_t      [GROUPS-1:0]                       mean_avg_wide;
  logic          [GROUPS-1:0][       SCALED2_W-1:0] power_avg_wide;
  logic          [GROUPS-1:0][          LEAD_W-1:0] lead;
  logic          [GROUPS-1:0][SUM2_W+SCALE_MAX-1:0] scaled_max_wide;
  logic          [GROUPS-1:0][SUM2_W+SCALE_MAX-1:0] scaled_min_wide;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      scaled_mean_wide[group] = (SUM1_W + SCALE_MAX)'(total_mean_q[group]) <<< up_q[group];
      scaled_power_wide[group] = (SUM2_W + SCALE_MAX)'(total_power_q[group]) << up_q[group];
      mean_avg_wide[group] = scaled_mean_q[group] >>> kappa;
      power_avg_wide[group] = scaled_power_q[group] >> kappa;
      scaled_max_wide[group] = (SUM2_W + SCALE_MAX)'(power_max_q[group]) << up_q[group];
      scaled_min_wide[group] = (SUM2_W + SCALE_MAX)'(power_min_q[group]) << up_q[group];
      lead[group] = '0;
      limit_shift[group] = NORM_W'(GAIN_LIMIT_BASE);
      for (int unsigned position = 0; position < M2_W; position++) begin
        if (power_avg_q[group][position]) begin
          lead[group] = LEAD_W'(position);
        end
        if (dev_above_q[group][position] || dev_below_q[group][position]) begin
          limit_shift[group] = NORM_W'(position + 1 + GAIN_LIMIT_BASE);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (busy_q && count_q == phase_t'(TOTAL_COUNT)) begin
        total_mean_q[group] <= {
          sum_mean_high_q[group] + (SUM1_W - SUM1_LOW_W)'(sum_mean_carry_q[group]),
          sum_mean_low_q[group]
        };
        total_power_q[group] <= {
          sum_power_high_q[group] + (SUM2_W - SUM2_LOW_W)'(sum_power_carry_q[group]),
          sum_power_low_q[group]
        };
      end
      if (busy_q && count_q == phase_t'(SCALE_COUNT)) begin
        scaled_mean_q[group]  <= scaled_mean_wide[group][SCALED1_W-1:0];
        scaled_power_q[group] <= scaled_power_wide[group][SCALED2_W-1:0];
        scaled_max_q[group]   <= scaled_max_wide[group][M2_W-1:0];
        scaled_min_q[group]   <= scaled_min_wide[group][M2_W-1:0];
      end
      if (busy_q && count_q == phase_t'(MEAN_COUNT)) begin
        mean_avg_q[group]    <= mean_avg_wide[group][M1_W-1:0];
        power_avg_q[group]   <= power_avg_wide[group][M2_W-1:0];
        leak_offset_q[group] <= leak_offset_t'(sum_offset_q[group]) <<< leak_shift;
        leak_gain_q[group]   <= leak_gain_t'(sum_gain_q[group]) <<< leak_shift;
      end
      if (busy_q && count_q == phase_t'(NORM_COUNT)) begin
        norm_shift_q[group] <= NORM_W'(lead[group]) + NORM_W'(gain_shift_q[group]);
        power_zero_q[group] <= power_avg_q[group] == '0;
        dev_above_q[group]  <= scaled_max_q[group] - power_avg_q[group];
        dev_below_q[group]  <= power_avg_q[group] - scaled_min_q[group];
      end
      if (busy_q && count_q == phase_t'(LIMIT_COUNT) && limit_shift[group] > norm_shift_q[group]) begin
        norm_shift_q[group] <= limit_shift[group];
      end
    end
  end

  // LANE UPDATES
  m1_t                                           mean_scaled_q;  // M1(c)
  m2_t                                           power_scaled_q;  // M2(c)
  logic signed  [                       E_W-1:0] mean_dev_q;  // e(c)
  logic         [                     F_LOW_W:0] power_dev_low_q;
  logic         [              M2_W-F_LOW_W-1:0] power_high_q;
  logic         [              M2_W-F_LOW_W-1:0] power_avg_high_q;
  logic signed  [               BASE_LEAK_W-1:0] base_leak_q;  // o 2^16 + fo + 2^15 - leakage
  logic signed  [               MEAN_PROD_W-1:0] mean_dev_prod_q;
  logic signed  [                       E_W-1:0] mean_dev_shifted_q;
  logic signed  [                       F_W-1:0] power_dev_q;  // f(c)
  logic signed  [              POWER_PROD_W-1:0] power_dev_prod_q;
  logic signed  [               BASE_LEAK_W-1:0] base_leak_mid_q;
  logic signed  [               BASE_LEAK_W-1:0] base_leak_delay_q;
  logic signed  [                       Q_W-1:0] power_dev_scaled_q;  // q(c)
  logic         [                     SPLIT_W:0] offset_low_q;
  logic signed  [       BASE_LEAK_W-SPLIT_W-1:0] offset_base_high_q;
  logic signed  [               E_W-SPLIT_W-1:0] offset_dev_high_q;
  q_sat_t                                        power_dev_sat_q;
  offset_sum_t                                   offset_sum_q;  // X(c) + 2^15
  logic         [              GAIN_NEG_LOW_W:0] leak_low_q;
  logic signed  [    Q_SAT_W-GAIN_NEG_LOW_W-1:0] leak_q_high_q;
  logic signed  [LEAK_GAIN_W-GAIN_NEG_LOW_W-1:0] leak_g_high_q;
  gain_neg_t                                     gain_neg_q;  // -dg(c)
  gain_clamp_t                                   gain_neg_clamp_q;
  logic         [                     SPLIT_W:0] gain_low_q;
  logic signed  [       BASE_GAIN_W-SPLIT_W-1:0] gain_base_high_q;
  logic signed  [      GAIN_CLAMP_W-SPLIT_W-1:0] gain_neg_high_q;
  gain_sum_t                                     gain_sum_q;  // Y(c) + 2^15
  logic         [          ST_GAIN_SUM:ST_CLAMP] keep_q;  // Pm is zero, the gain is left as it is
  base_offset_t                                  base_offset_q;
  base_gain_t   [             ST_CLAMP:ST_SCALE] base_gain_q;
  logic signed  [                       E_W-1:0] mean_dev_shifted;
  logic signed  [              M1_W+SCALE_MAX:0] mean_scaled_wide;
  logic         [            M2_W+SCALE_MAX-1:0] power_scaled_wide;
  logic         [                M2_W-F_LOW_W:0] power_dev_high;
  logic signed  [                       Q_W-1:0] power_dev_scaled;
  logic signed  [      OFFSET_SUM_W-SPLIT_W-1:0] offset_high;
  logic signed  [ GAIN_NEG_W-GAIN_NEG_LOW_W-1:0] leak_high;
  logic signed  [        GAIN_SUM_W-SPLIT_W-1:0] gain_high;
  logic                                          power_dev_fits;
  offset_sum_t                                   offset_clamped;
  gain_sum_t                                     gain_clamped;
  gain_clamp_t                                   gain_neg_clamp;
  up_t                                           lane_up;

  // M1 and M2 fit their formats, because W1 and W2 sum at most 2^nu values.
  assign lane_up = up_q[stage_group_q[ST_PICK]];
  assign mean_scaled_wide = (M1_W + SCALE_MAX + 1)'(pick_mean_q) <<< lane_up;
  assign power_scaled_wide = (M2_W + SCALE_MAX)'(pick_power_q) << lane_up;

  assign power_dev_high = {1'b0, power_high_q} - {1'b0, power_avg_high_q} -
      (M2_W - F_LOW_W + 1)'(power_dev_low_q[F_LOW_W]);

  // f rg 2^33 >>> (lambda + gs + 9) is (f rg) >>> (h + 9) for h >= -9 and (f rg) << -(h + 9)
  // otherwise.
  assign power_dev_scaled = $signed(
      {power_dev_prod_q, {GAIN_NORM{1'b0}}}
  ) >>> (norm_shift_q[stage_group_q[ST_LOOP_GAIN]] + NORM_W'(OG_SCALE_LOG2));

  // e ro >>> (so + 9) is at most e / 2 in magnitude, so it fits the width of e.
  assign mean_dev_shifted = E_W'(mean_dev_prod_q >>>
      (offset_shift_q[stage_group_q[ST_SCALE_OFFSET]] + OG_SHIFT_W'(OG_SCALE_LOG2)));

  assign power_dev_fits = power_dev_scaled_q[Q_W-1:Q_SAT_W-1] == '0 ||
      power_dev_scaled_q[Q_W-1:Q_SAT_W-1] == '1;

  assign offset_high = (OFFSET_SUM_W - SPLIT_W)'(offset_base_high_q) +
      (OFFSET_SUM_W - SPLIT_W)'(offset_dev_high_q) + (OFFSET_SUM_W - SPLIT_W)'(offset_low_q[SPLIT_W]);
  assign leak_high = (GAIN_NEG_W - GAIN_NEG_LOW_W)'(leak_q_high_q) + (GAIN_NEG_W - GAIN_NEG_LOW_W)'(leak_g_high_q) +
      (GAIN_NEG_W - GAIN_NEG_LOW_W)'(leak_low_q[GAIN_NEG_LOW_W]);
  assign gain_high = (GAIN_SUM_W - SPLIT_W)'(gain_base_high_q) + (GAIN_SUM_W - SPLIT_W)'(gain_neg_high_q) +
      (GAIN_SUM_W - SPLIT_W)'(gain_low_q[SPLIT_W]);

  always_comb begin
    if (offset_sum_q > OFFSET_SUM_MAX) begin
      offset_clamped = OFFSET_SUM_MAX;
    end else if (offset_sum_q < OFFSET_SUM_MIN) begin
      offset_clamped = OFFSET_SUM_MIN;
    end else begin
      offset_clamped = offset_sum_q;
    end

    // Clamping -dg to +-2^32 rather than 2^33 gives the same Y(c) after its own clamp, because
    // g 2^16 + fg lies within +-(2^31 + 2^15).
    if (gain_neg_q > GAIN_NEG_W'(GAIN_CLAMP_MAX)) begin
      gain_neg_clamp = GAIN_CLAMP_MAX;
    end else if (gain_neg_q < GAIN_NEG_W'(GAIN_CLAMP_MIN)) begin
      gain_neg_clamp = GAIN_CLAMP_MIN;
    end else begin
      gain_neg_clamp = gain_neg_q[GAIN_CLAMP_W-1:0];
    end

    if (keep_q[ST_GAIN_SUM]) begin
      gain_clamped = gain_sum_q;
    end else if (gain_sum_q > GAIN_SUM_MAX) begin
      gain_clamped = GAIN_SUM_MAX;
    end else if (gain_sum_q < GAIN_SUM_MIN) begin
      gain_clamped = GAIN_SUM_MIN;
    end else begin
      gain_clamped = gain_sum_q;
    end
  end

  always_ff @(posedge clk_i) begin
    base_offset_q <= pick_base_offset_q;
    base_gain_q <= {base_gain_q[ST_CLAMP-1:ST_SCALE], pick_base_gain_q};

    // Scale
    mean_scaled_q <= mean_scaled_wide[M1_W-1:0];
    power_scaled_q <= power_scaled_wide[M2_W-1:0];

    // Deviations from the group means, and the offset base less its leakage
    mean_dev_q <= E_W'(mean_scaled_q) - E_W'(mean_avg_q[stage_group_q[ST_SCALE]]);
    power_dev_low_q <= {1'b0, power_scaled_q[F_LOW_W-1:0]} -
        {1'b0, power_avg_q[stage_group_q[ST_SCALE]][F_LOW_W-1:0]};
    power_high_q <= power_scaled_q[M2_W-1:F_LOW_W];
    power_avg_high_q <= power_avg_q[stage_group_q[ST_SCALE]][M2_W-1:F_LOW_W];
    base_leak_q <= BASE_LEAK_W'(base_offset_q) - BASE_LEAK_W'(leak_offset_q[stage_group_q[ST_SCALE]]);

    // Loop scales
    mean_dev_prod_q <= mean_dev_q * $signed({1'b0, offset_scale_q[stage_group_q[ST_DEV]]});
    power_dev_q <= {power_dev_high, power_dev_low_q[F_LOW_W-1:0]};
    base_leak_mid_q <= base_leak_q;

    // Loop gains
    mean_dev_shifted_q <= mean_dev_shifted;
    power_dev_prod_q <= power_dev_q * $signed({1'b0, gain_scale_q[stage_group_q[ST_SCALE_OFFSET]]});
    base_leak_delay_q <= base_leak_mid_q;

    // q(c), low half of X(c) + 2^15
    power_dev_scaled_q <= power_dev_scaled;
    offset_low_q <= {1'b0, base_leak_delay_q[SPLIT_W-1:0]} +
        {1'b0, mean_dev_shifted_q[SPLIT_W-1:0]};
    offset_base_high_q <= base_leak_delay_q[BASE_LEAK_W-1:SPLIT_W];
    offset_dev_high_q <= mean_dev_shifted_q[E_W-1:SPLIT_W];

    // q(c) is held within +-2^34, which leaves the clamped -dg(c) unchanged, because the leakage is
    // below 2^31.
    if (power_dev_fits) begin
      power_dev_sat_q <= power_dev_scaled_q[Q_SAT_W-1:0];
    end else begin
      power_dev_sat_q <= power_dev_scaled_q[Q_W-1] ? Q_SAT_MIN : Q_SAT_MAX;
    end
    offset_sum_q <= {offset_high, offset_low_q[SPLIT_W-1:0]};

    // q(c) plus the leakage
    leak_low_q <= {1'b0, power_dev_sat_q[GAIN_NEG_LOW_W-1:0]} +
        {1'b0, leak_gain_q[stage_group_q[ST_SAT]][GAIN_NEG_LOW_W-1:0]};
    leak_q_high_q <= power_dev_sat_q[Q_SAT_W-1:GAIN_NEG_LOW_W];
    leak_g_high_q <= leak_gain_q[stage_group_q[ST_SAT]][LEAK_GAIN_W-1:GAIN_NEG_LOW_W];
    gain_neg_q <= {leak_high, leak_low_q[GAIN_NEG_LOW_W-1:0]};

    // -dg(c) clamped, zero when Pm is zero
    keep_q[ST_CLAMP] <= power_zero_q[stage_group_q[ST_LEAK]];
    keep_q[ST_CLAMP+1] <= keep_q[ST_CLAMP];
    keep_q[ST_GAIN_SUM] <= keep_q[ST_CLAMP+1];
    gain_neg_clamp_q <= power_zero_q[stage_group_q[ST_LEAK]] ? '0 : gain_neg_clamp;

    // Y(c) + 2^15 = g 2^16 + fg + 2^15 - (-dg)
    gain_low_q <= {1'b0, base_gain_q[ST_CLAMP][SPLIT_W-1:0]} +
        {1'b0, ~gain_neg_clamp_q[SPLIT_W-1:0]} + (SPLIT_W + 1)'(1);
    gain_base_high_q <= base_gain_q[ST_CLAMP][BASE_GAIN_W-1:SPLIT_W];
    gain_neg_high_q <= ~gain_neg_clamp_q[GAIN_CLAMP_W-1:SPLIT_W];
    gain_sum_q <= {gain_high, gain_low_q[SPLIT_W-1:0]};
  end

  // RESULT
  // Cleared at the run, so lanes of the groups that did not run read 0.
  og_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (run_i.run) begin
      result_q <= '0;
    end else begin
      if (busy_q && count_q == phase_t'(NORM_COUNT)) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          result_q.gain_kept[group] <= groups_q[group] && power_avg_q[group] == '0;
        end
      end
      if (stage_valid_q[ST_SAT] && groups_q[stage_group_q[ST_SAT]]) begin
        result_q.offset[stage_index_q[ST_SAT]] <= offset_clamped[BASE_OFFSET_W-1:OG_FRAC_W];
        result_q.offset_frac[stage_index_q[ST_SAT]] <= {
          ~offset_clamped[OG_FRAC_W-1], offset_clamped[OG_FRAC_W-2:0]
        };
      end
      if (stage_valid_q[ST_GAIN_SUM] && groups_q[stage_group_q[ST_GAIN_SUM]]) begin
        result_q.valid[stage_index_q[ST_GAIN_SUM]] <= 1'b1;
        result_q.gain[stage_index_q[ST_GAIN_SUM]] <= gain_clamped[BASE_GAIN_W-1:OG_FRAC_W];
        result_q.gain_frac[stage_index_q[ST_GAIN_SUM]] <= {
          ~gain_clamped[OG_FRAC_W-1], gain_clamped[OG_FRAC_W-2:0]
        };
      end
    end
  end

  assign result_o = result_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Results must stand from edge E + CAL_WRITE - 8 with the run in the cycle after E + CAL_DECIDE.
  if (CAL_DECIDE + 2 + LAST_COUNT > CAL_WRITE - 8) begin : gen_schedule_error
    $error("tic_og_loop schedule does not fit before CAL_WRITE");
  end

  logic [GROUPS-1:0] run_counts_ok;
  logic [GROUPS-1:0] scaled_fit;
  logic [GROUPS-1:0] means_fit;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      run_counts_ok[group] = !run_i.groups[group] ||
          (sums_i.count[group] != '0 &&
           sums_i.count[group] <= (win_count_t'(1) << WINDOW_LOG2_MAX));
      scaled_fit[group] = !groups_q[group] ||
          ($signed(scaled_mean_wide[group][SUM1_W+SCALE_MAX-1:SCALED1_W-1]) inside {0, -1} &&
           scaled_power_wide[group][SUM2_W+SCALE_MAX-1:SCALED2_W] == '0);
      means_fit[group] = !groups_q[group] ||
          ($signed(mean_avg_wide[group][SCALED1_W-1:M1_W-1]) inside {0, -1} &&
           power_avg_wide[group][SCALED2_W-1:M2_W] == '0);
    end
  end

  `TIC_OG_LOOP_ASSERT(a_run_idle, run_i.run |-> !busy_q)
  `TIC_OG_LOOP_ASSERT(a_run_counts, run_i.run |-> run_counts_ok == '1)
  `TIC_OG_LOOP_ASSERT(a_result_held, !busy_q && !run_i.run |=> $stable(result_o))
  `TIC_OG_LOOP_ASSERT(a_scaled_fit, busy_q && count_q == phase_t'(SCALE_COUNT) |-> scaled_fit == '1)
  `TIC_OG_LOOP_ASSERT(a_means_fit, busy_q && count_q == phase_t'(MEAN_COUNT) |-> means_fit == '1)
  `TIC_OG_LOOP_ASSERT(a_lane_scaled_fit,
                      stage_valid_q[ST_PICK] && groups_q[stage_group_q[ST_PICK]] |-> $signed
                      (mean_scaled_wide[M1_W+SCALE_MAX:M1_W-1])
                      inside {0, -1} && power_scaled_wide[M2_W+SCALE_MAX-1:M2_W] == '0)

  `undef TIC_OG_LOOP_ASSERT
`endif

endmodule
