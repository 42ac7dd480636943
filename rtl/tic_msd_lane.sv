// Squared differences and the live and committed MSD accumulators of one lane.
module tic_msd_lane
  import tic_pkg::*;
#(
    localparam int unsigned SUM_LAGS      = 2,  // u_1 and u_2 go to the window sums
    localparam int unsigned LEFT_SHIFT_W  = 4,
    localparam int unsigned RIGHT_SHIFT_W = 3,
    localparam int unsigned ROUND_W       = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input sample_t z_i,  // tap
    input sample_t [LAGS-1:0] partner_i,  // z of lane c - L, same cycle
    output logic [POWER_SQ_W-1:0] power_o,  // z^2, one cycle after z_i
    output logic [SUM_LAGS-1:0][DIFF_SQ_W-1:0] diff_sq_o,  // u_1 and u_2, two cycles after
    input logic recursive_i,  // static over a window
    input logic [4:0] beta_k_i,  // static over a window
    input logic [LEFT_SHIFT_W-1:0] left_i,  // 16 - k, or 0 when k > 16
    input logic [RIGHT_SHIFT_W-1:0] right_i,  // k - 16, or 0 when k <= 16
    input logic [ROUND_W-1:0] round_i,  // 2^(k - 17), or 0 when k <= 16
    input logic add_i,  // update C with the term
    input logic clear_i,
    input logic commit_i,
    input logic restore_i,
    output acc_t [LAGS-1:0] committed_o
);

`ifndef SYNTHESIS
  `define TIC_MSD_LANE_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam int unsigned DIFF_W = SAMPLE_W + 1;
  localparam int unsigned ROUNDED_W = DIFF_SQ_W + 1;
  localparam int unsigned SHAPED_W = DIFF_SQ_W + ACC_FRAC - BETA_K_MIN;  // u << 12 at k = 4

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [DIFF_SQ_W-1:0] diff_sq_t;
  typedef logic [SHAPED_W-1:0] shaped_t;

  diff_t    [      LAGS-1:0]                diff_q;
  logic     [POWER_SQ_W-1:0]                power_q;
  diff_sq_t [      LAGS-1:0]                diff_sq_q;
  shaped_t  [      LAGS-1:0]                term_q;
  acc_t     [      LAGS-1:0]                live_q;
  acc_t     [      LAGS-1:0]                committed_q;
  logic     [      LAGS-1:0][ROUNDED_W-1:0] rounded;
  acc_t     [      LAGS-1:0]                subtrahend;
  acc_t     [      LAGS-1:0]                live_next;

  // DIFFERENCE AND POWER
  always_ff @(posedge clk_i) begin
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      diff_q[lag] <= DIFF_W'(z_i) - DIFF_W'(partner_i[lag]);
    end
    power_q <= POWER_SQ_W'(z_i * z_i);
  end

  // SQUARE
  // The difference of two 16-bit samples is at most 2^16 - 1 in magnitude, so its square fits in
  // DIFF_SQ_W bits.
  always_ff @(posedge clk_i) begin
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      diff_sq_q[lag] <= DIFF_SQ_W'(diff_q[lag] * diff_q[lag]);
    end
  end

  // TERM
  always_comb begin
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      rounded[lag] = ROUNDED_W'(diff_sq_q[lag]) + ROUNDED_W'(round_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      if (recursive_i) begin
        term_q[lag] <= SHAPED_W'(rounded[lag] >> right_i) << left_i;
      end else begin
        term_q[lag] <= SHAPED_W'(diff_sq_q[lag]);
      end
    end
  end

  // ACCUMULATE
  // C - (C >> k) + t is one 3:2 compression of C, ~(C >> k) and t, then a carry-propagate add
  // whose carry-in supplies the +1 of the two's complement. In block mode the subtrahend is zero
  // and the same adder gives C + t.
  always_comb begin
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      acc_t inverted;
      acc_t term;
      acc_t sum;
      logic [ACC_W-2:0] carry;  // the carry out of the top bit is dropped
      subtrahend[lag] = recursive_i ? live_q[lag] >> beta_k_i : '0;
      inverted = ~subtrahend[lag];
      term = ACC_W'(term_q[lag]);
      sum = live_q[lag] ^ inverted ^ term;
      carry = (ACC_W - 1)'((live_q[lag] & inverted) | (live_q[lag] & term) | (inverted & term));
      live_next[lag] = sum + {carry, 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      committed_q <= '0;
    end else begin
      for (int unsigned lag = 0; lag < LAGS; lag++) begin
        if (clear_i) begin
          live_q[lag]      <= '0;
          committed_q[lag] <= '0;
        end else if (commit_i) begin
          committed_q[lag] <= live_q[lag];
        end else if (restore_i) begin
          live_q[lag] <= committed_q[lag];
        end else if (add_i) begin
          live_q[lag] <= live_next[lag];
        end
      end
    end
  end

  assign power_o     = power_q;
  assign diff_sq_o   = diff_sq_q[SUM_LAGS-1:0];
  assign committed_o = committed_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned WIDE_W = ACC_W + 1;

  logic [LAGS-1:0] wrap;

  always_comb begin
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      logic [WIDE_W-1:0] exact;
      exact = WIDE_W'(live_q[lag]) - WIDE_W'(subtrahend[lag]) + WIDE_W'(term_q[lag]);
      wrap[lag] = exact[ACC_W];
    end
  end

  `TIC_MSD_LANE_ASSERT(a_no_wrap, !(add_i && !clear_i && !commit_i && !restore_i) || wrap == '0)
  `TIC_MSD_LANE_ASSERT(a_one_action, $onehot0({commit_i, restore_i}))
  `TIC_MSD_LANE_ASSERT(a_decision_not_with_add, !(add_i && (commit_i || restore_i)))
  `TIC_MSD_LANE_ASSERT(a_clear_zero, clear_i |=> live_q == '0 && committed_q == '0)
  `TIC_MSD_LANE_ASSERT(a_decision_copies,
                       (commit_i || restore_i) && !clear_i |=> live_q == committed_q)
  `TIC_MSD_LANE_ASSERT(a_committed_held, !commit_i && !clear_i |=> $stable(committed_q))
  `TIC_MSD_LANE_ASSERT(a_shift_in_range,
                       !recursive_i || (beta_k_i >= 5'(BETA_K_MIN) && beta_k_i <= 5'(BETA_K_MAX)))

  `undef TIC_MSD_LANE_ASSERT
`endif

endmodule
