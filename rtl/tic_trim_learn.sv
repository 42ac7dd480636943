// Step learning per channel from the drift of d(m) - d(ref) after one-code tracking steps.
module tic_trim_learn
  import tic_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  mode_e                   mode_i,           // running mode
    input  skew_t      [ LANES-1:0] skew_i,           // running working set
    input  mode_e                   mode_next_i,      // running mode after this slot
    input  skew_t      [ LANES-1:0] skew_next_i,      // its working set after this slot
    input  trim_step_t [ LANES-1:0] step_i,           // running steps
    input  logic                    update_i,         // tracker update at a read point
    input  logic       [GROUPS-1:0] update_groups_i,
    input  logic       [GROUPS-1:0] settled_i,        // gain shift of the update at TRACK_FLOOR
    input  lane_idx_t               update_ref_i,     // EST_REF of the update
    input  logic       [       7:0] period_i,         // LEARN_PERIOD
    input  logic       [       3:0] shift_i,          // LEARN_SHIFT
    input  logic                    event_i,          // an event is accepted on event_mask_i
    input  logic       [ LANES-1:0] event_mask_i,
    input  logic                    track_i,          // the event is a tracking event
    input  logic       [ LANES-1:0] up_i,             // its step direction per channel
    input  lane_idx_t               event_ref_i,      // its EST_REF
    input  trim_step_t [ LANES-1:0] event_step_i,     // steps the event takes
    input  logic                    land_i,           // the busy event lands on this slot
    input  skew_t      [ LANES-1:0] held_skew_i,
    input  logic                    idle_i,           // mode switch or calibration reset
    input  logic                    clear_i,          // calibration reset of the running mode
    output logic       [ LANES-1:0] step_we_o,
    output trim_step_t [ LANES-1:0] step_o
);

`ifndef SYNTHESIS
  `define TIC_TRIM_LEARN_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam int unsigned DIFF_W = SKEW_W + 1;  // v and x0
  localparam int unsigned TREND_W = DIFF_W + 1;
  localparam int unsigned START_W = TREND_W + 1;  // x0 + trend
  localparam int unsigned OBSERVED_W = START_W + 1;
  localparam int unsigned LEARN_W = OBSERVED_W + 1;
  localparam logic signed [LEARN_W-1:0] LEARN_MIN = LEARN_W'(STEP_LEARN_MIN);
  localparam logic signed [LEARN_W-1:0] LEARN_MAX = LEARN_W'(65535);
  localparam int unsigned LIMIT_SHIFT = 3;  // trend bound is step / 8

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TREND_W-1:0] trend_t;
  typedef logic signed [START_W-1:0] start_t;
  typedef logic signed [OBSERVED_W-1:0] observed_t;
  typedef logic signed [LEARN_W-1:0] learn_t;
  typedef logic [7:0] period_t;

  typedef enum logic [1:0] {
    LEARN_IDLE    = 2'd0,
    LEARN_ARMED   = 2'd1,  // tracking step accepted, waiting for its landing
    LEARN_OBSERVE = 2'd2   // landed, counting tracker updates
  } learn_state_e;

  // Per mode and channel
  diff_t        [ MODES-1:0][ LANES-1:0] last_q;
  trend_t       [ MODES-1:0][ LANES-1:0] trend_q;
  period_t      [ MODES-1:0][GROUPS-1:0] period_q;

  // Running mode only, idle after a switch
  learn_state_e [ LANES-1:0]             state_q;
  logic         [ LANES-1:0]             up_q;
  start_t       [ LANES-1:0]             base_q;  // armed: trend, observing: x0 + trend
  period_t      [ LANES-1:0]             count_q;
  lane_idx_t                             event_ref_q;
  skew_t        [GROUPS-1:0]             ref_skew_q;  // d(ref) of each group at this read point
  skew_t        [GROUPS-1:0]             event_ref_skew;  // d(ref) of each group for a landing
  logic         [GROUPS-1:0]             settled_q;  // at the group's last tracker update

  // Update terms
  lane_idx_t    [GROUPS-1:0]             ref_next;
  logic         [ LANES-1:0]             lane_update;
  logic         [GROUPS-1:0]             period_hit;
  diff_t        [ LANES-1:0]             relative;  // v(m)
  trend_t       [ LANES-1:0]             trend_new;
  start_t       [ LANES-1:0]             landed;  // x0(m) + trend
  observed_t    [ LANES-1:0]             observed;
  observed_t    [ LANES-1:0]             observed_scaled;
  learn_t       [ LANES-1:0]             learned;
  logic         [ LANES-1:0]             observe_hit;
  logic         [ LANES-1:0]             arm_ok;
  trend_t       [ LANES-1:0]             trend_size;
  trim_step_t   [ LANES-1:0]             trend_limit;

  // Lane of the reference of group g, ref being EST_REF modulo K
  function automatic lane_idx_t ref_lane(input mode_e mode, input lane_idx_t est_ref,
                                         input logic group);
    lane_idx_t result;
    result = est_ref;
    if (mode == MODE_DUAL) begin
      result[LANE_W-1] = group;
    end
    return result;
  endfunction

  // REFERENCE SKEWS
  // The working set after this slot is the one the next read point sees, so the reference skew of
  // every group is taken a cycle ahead and the read point starts from a register.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      ref_next[g] = ref_lane(mode_next_i, update_ref_i, g[0]);
      event_ref_skew[g] = skew_i[ref_lane(mode_i, event_ref_q, g[0])];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GROUPS; g++) begin
      ref_skew_q[g] <= skew_next_i[ref_next[g]];
    end
  end

  // TERMS
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      period_hit[g] = period_q[mode_i][g] + 8'd1 >= period_i;
    end

    for (int l = 0; l < LANES; l++) begin
      lane_update[l] = update_i && update_groups_i[lane_group(mode_i, l)];
      relative[l] = diff_t'(skew_i[l]) - diff_t'(ref_skew_q[lane_group(mode_i, l)]);
      trend_new[l] = trend_t'(skew_i[l]) - trend_t'(ref_skew_q[lane_group(mode_i, l)]) -
          trend_t'(last_q[mode_i][l]);

      // x0 comes from the landed pairs, and the reference is never part of a tracking step.
      landed[l] = start_t'(held_skew_i[l]) - start_t'(event_ref_skew[lane_group(mode_i, l)]) +
          base_q[l];

      // The observation takes off the trend from before the event. A period that ends between the
      // landing and the observation would otherwise put the landing step itself into the trend.
      observed[l] = observed_t'(skew_i[l]) - observed_t'(ref_skew_q[lane_group(mode_i, l)]) -
          observed_t'(base_q[l]);
      observed_scaled[l] = observed[l] >>> shift_i;
      if (up_q[l]) begin
        learned[l] = learn_t'(step_i[l]) - learn_t'(observed_scaled[l]);
      end else begin
        learned[l] = learn_t'(step_i[l]) + learn_t'(observed_scaled[l]);
      end
      observe_hit[l] = lane_update[l] && state_q[l] == LEARN_OBSERVE &&
                       count_q[l] + 8'd1 >= period_i;

      trend_size[l] = trend_q[mode_i][l][TREND_W-1] ? -trend_q[mode_i][l] : trend_q[mode_i][l];
      trend_limit[l] = event_step_i[l] >> LIMIT_SHIFT;
      arm_ok[l] = settled_q[lane_group(mode_i, l)] && trend_size[l] <= trend_t'(trend_limit[l]);
    end
  end

  // TREND PER PERIOD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= '0;
      trend_q  <= '0;
      period_q <= '0;
    end else if (clear_i) begin
      last_q[mode_i]   <= '0;
      trend_q[mode_i]  <= '0;
      period_q[mode_i] <= '0;
    end else if (update_i) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (update_groups_i[g]) begin
          period_q[mode_i][g] <= period_hit[g] ? 8'd0 : period_q[mode_i][g] + 8'd1;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (lane_update[l] && period_hit[lane_group(mode_i, l)]) begin
          trend_q[mode_i][l] <= trend_new[l];
          last_q[mode_i][l]  <= relative[l];
        end
      end
    end
  end

  // SETTLED GROUPS
  // Learning waits until the tracker gain has reached its floor. Before that the tracker still
  // averages its first windows, and d moves by far more than a step error between two updates.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (idle_i) begin
      settled_q <= '0;
    end else if (update_i) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (update_groups_i[g]) begin
          settled_q[g] <= settled_i[g];
        end
      end
    end
  end

  // LEARNERS
  // Another event on a channel makes its learner idle, and only an idle learner is armed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {LANES{LEARN_IDLE}};
      up_q        <= '0;
      base_q      <= '0;
      count_q     <= '0;
      event_ref_q <= '0;
    end else if (idle_i) begin
      state_q <= {LANES{LEARN_IDLE}};
    end else begin
      if (event_i && track_i) begin
        event_ref_q <= event_ref_i;
      end
      for (int l = 0; l < LANES; l++) begin
        if (event_i && event_mask_i[l]) begin
          if (state_q[l] == LEARN_IDLE && track_i && arm_ok[l]) begin
            state_q[l] <= LEARN_ARMED;
            up_q[l]    <= up_i[l];
            base_q[l]  <= start_t'(trend_q[mode_i][l]);
          end else begin
            state_q[l] <= LEARN_IDLE;
          end
        end else if (land_i && state_q[l] == LEARN_ARMED) begin
          state_q[l] <= LEARN_OBSERVE;
          base_q[l]  <= landed[l];
          count_q[l] <= '0;
        end else if (lane_update[l] && state_q[l] == LEARN_OBSERVE) begin
          if (observe_hit[l]) begin
            state_q[l] <= LEARN_IDLE;
          end else begin
            count_q[l] <= count_q[l] + 8'd1;
          end
        end
      end
    end
  end

  // STEP UPDATE
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      step_we_o[l] = observe_hit[l] && !idle_i && !(event_i && event_mask_i[l]);
      if (learned[l] < LEARN_MIN) begin
        step_o[l] = trim_step_t'(LEARN_MIN);
      end else if (learned[l] > LEARN_MAX) begin
        step_o[l] = trim_step_t'(LEARN_MAX);
      end else begin
        step_o[l] = trim_step_t'(learned[l]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `TIC_TRIM_LEARN_ASSERT(a_period_set, !update_i || period_i != '0)

  // The reference skews taken a cycle ahead are those of the read point.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group_assert
    lane_idx_t reference;
    assign reference = ref_lane(mode_i, update_ref_i, g[0]);

    `TIC_TRIM_LEARN_ASSERT(
        a_reference_ahead,
        update_i && (g == 0 || mode_i == MODE_DUAL) |-> ref_skew_q[g] == skew_i[reference])
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_assert
    `TIC_TRIM_LEARN_ASSERT(
        a_learn_observed,
        step_we_o[l] |-> state_q[l] == LEARN_OBSERVE && step_o[l] >= trim_step_t'(LEARN_MIN))

    `TIC_TRIM_LEARN_ASSERT(
        a_armed_by_step,
        state_q[l] == LEARN_IDLE ##1 state_q[l] == LEARN_ARMED |-> $past(event_i && track_i))
  end

  `TIC_TRIM_LEARN_ASSERT(a_state_known, !$isunknown({state_q, step_we_o}))

  `undef TIC_TRIM_LEARN_ASSERT
`endif

endmodule
