// Gated per-channel window sums of z and z^2 for the offset and gain loops.
module tic_og_win
  import tic_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  tap_terms_t                  terms_i,     // slot n in the cycle before edge n + 47
    input  qual_decision_t              decision_i,  // window ending on slot E, before edge E + 48
    output og_win_t                     held_o,      // slots S to E, from edge E + 48 on
    output og_win_t                     prev_o,      // the window decided before
    output logic           [GROUPS-1:0] taken_o      // the held window had an eligible slot
);

`ifndef SYNTHESIS
  `define TIC_OG_WIN_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam int unsigned MEAN_HIGH_W = WIN_MEAN_W - WIN_MEAN_LOW_W;
  localparam int unsigned POWER_HIGH_W = WIN_POWER_W - WIN_POWER_LOW_W;
  localparam win_count_t COUNT_MAX = win_count_t'(1) << WINDOW_LOG2_MAX;

  // SLOT GATING
  // The sums take slot n at edge n + 47, one edge ahead of the recursive estimators, so in the
  // cycle of the decision they hold exactly slots S to E and the decision edge copies them.
  logic              first;
  logic [GROUPS-1:0] add_group;
  logic [ LANES-1:0] add;

  assign first = terms_i.update && terms_i.first;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      add_group[group] = terms_i.update && terms_i.eligible[group];
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      add[lane] = add_group[lane_group(terms_i.mode, lane)];
    end
  end

  // ELIGIBLE SLOTS
  win_count_t [GROUPS-1:0] count_q;
  win_count_t [GROUPS-1:0] held_count_q;
  win_count_t [GROUPS-1:0] prev_count_q;
  logic       [GROUPS-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      held_count_q <= '0;
      prev_count_q <= '0;
      taken_q      <= '0;
    end else begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        if (first) begin
          count_q[group] <= win_count_t'(add_group[group]);
        end else if (add_group[group]) begin
          count_q[group] <= count_q[group] + win_count_t'(1);
        end
      end
      if (decision_i.decide) begin
        held_count_q <= count_q;
        prev_count_q <= held_count_q;
        for (int unsigned group = 0; group < GROUPS; group++) begin
          taken_q[group] <= count_q[group] != '0;
        end
      end
    end
  end

  assign held_o.count = held_count_q;
  assign prev_o.count = prev_count_q;
  assign taken_o = taken_q;

  // The restart flag and BETA_K serve the recursive estimators, and the sums are copied at every
  // decision, whether the window passed or not.
  logic unused_terms;
  assign unused_terms = ^{terms_i.restart, terms_i.beta_k, decision_i.pass};

  // CHANNEL SUMS
  // Each sum is two short adders. The carry out of the low half goes into the high half on the
  // next slot that adds, and the decision resolves it into the held copy. The data registers need
  // no reset, because a decision only follows a window whose first slot restarted them.
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    win_mean_t                            mean_q;
    win_power_t                           power_q;
    win_mean_sum_t                        mean_held_q;
    win_power_sum_t                       power_held_q;
    win_mean_sum_t                        mean_prev_q;
    win_power_sum_t                       power_prev_q;
    logic           [   WIN_MEAN_LOW_W:0] mean_low;
    logic signed    [    MEAN_HIGH_W-1:0] mean_high;
    logic           [  WIN_POWER_LOW_W:0] power_low;
    logic           [   POWER_HIGH_W-1:0] power_high;
    logic           [ WIN_MEAN_LOW_W-1:0] mean_low_base;
    logic signed    [    MEAN_HIGH_W-1:0] mean_high_base;
    logic           [WIN_POWER_LOW_W-1:0] power_low_base;
    logic           [   POWER_HIGH_W-1:0] power_high_base;
    logic                                 mean_carry;
    logic                                 power_carry;

    assign mean_low_base = first ? '0 : mean_q.low;
    assign mean_high_base = first ? '0 : mean_q.high;
    assign mean_carry = !first && mean_q.carry;
    assign power_low_base = first ? '0 : power_q.low;
    assign power_high_base = first ? '0 : power_q.high;
    assign power_carry = !first && power_q.carry;

    assign mean_low = {1'b0, mean_low_base} + {1'b0, terms_i.z[lane][WIN_MEAN_LOW_W-1:0]};
    assign mean_high = mean_high_base + {MEAN_HIGH_W{terms_i.z[lane][SAMPLE_W-1]}} +
        MEAN_HIGH_W'(mean_carry);
    assign power_low = {1'b0, power_low_base} + {1'b0, terms_i.zz[lane][WIN_POWER_LOW_W-1:0]};
    assign power_high = power_high_base +
        POWER_HIGH_W'(terms_i.zz[lane][POWER_SQ_W-1:WIN_POWER_LOW_W]) + POWER_HIGH_W'(power_carry);

    always_ff @(posedge clk_i) begin
      if (add[lane]) begin
        mean_q <= '{
            high: mean_high,
            carry: mean_low[WIN_MEAN_LOW_W],
            low: mean_low[WIN_MEAN_LOW_W-1:0]
        };
        power_q <= '{
            high: power_high,
            carry: power_low[WIN_POWER_LOW_W],
            low: power_low[WIN_POWER_LOW_W-1:0]
        };
      end else if (first) begin
        mean_q  <= '0;
        power_q <= '0;
      end
      if (decision_i.decide) begin
        mean_prev_q  <= mean_held_q;
        power_prev_q <= power_held_q;
        mean_held_q  <= {mean_q.high + MEAN_HIGH_W'(mean_q.carry), mean_q.low};
        power_held_q <= {power_q.high + POWER_HIGH_W'(power_q.carry), power_q.low};
      end
    end

    assign held_o.mean[lane]  = mean_held_q;
    assign held_o.power[lane] = power_held_q;
    assign prev_o.mean[lane]  = mean_prev_q;
    assign prev_o.power[lane] = power_prev_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Windows are contiguous, so the slot after the last of a decided window is a first slot.
  `TIC_OG_WIN_ASSERT(a_decide_at_next_window, decision_i.decide |-> first)
  `TIC_OG_WIN_ASSERT(a_count_bound, count_q[0] <= COUNT_MAX && count_q[1] <= COUNT_MAX)
  `TIC_OG_WIN_ASSERT(a_single_group,
                     terms_i.update && terms_i.mode == MODE_SINGLE |-> !terms_i.eligible[1])
  `TIC_OG_WIN_ASSERT(a_known, !$isunknown({count_q, taken_q}))

  `undef TIC_OG_WIN_ASSERT
`endif

endmodule
