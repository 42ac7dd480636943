// Recursive mean and power of every channel at the tap, with a live and a committed copy.
module tic_og_est
  import tic_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  tap_terms_t     terms_i,
    input  qual_decision_t decision_i,
    output og_state_t      state_o
);

`ifndef SYNTHESIS
  `define TIC_OG_EST_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam int unsigned ROUND_K = ACC_FRAC + 1;  // k from which the input is rounded

  typedef logic [4:0] shift_t;

  acc_t        [LANES-1:0] power_q;
  acc_t        [LANES-1:0] power_commit_q;
  acc_signed_t [LANES-1:0] mean_q;
  acc_signed_t [LANES-1:0] mean_commit_q;
  mode_e                   mode_q;  // of the last slot at the tap, which maps lanes to groups
  logic                    rounded;
  shift_t                  up_shift;
  shift_t                  down_shift;
  logic        [      1:0] round_bit;  // k - 17 of the rounded form
  logic        [LANES-1:0] update;
  logic        [LANES-1:0] pass;
  acc_t        [LANES-1:0] power_next;
  acc_signed_t [LANES-1:0] mean_next;

  // INPUT SCALING
  // x << (16 - k) for k <= 16, and (x >> (k - 16)) + x[k - 17], the rounded form, above.
  assign rounded    = terms_i.beta_k >= shift_t'(ROUND_K);
  assign up_shift   = rounded ? '0 : shift_t'(ACC_FRAC) - terms_i.beta_k;
  assign down_shift = rounded ? terms_i.beta_k - shift_t'(ACC_FRAC) : '0;
  assign round_bit  = 2'(terms_i.beta_k - shift_t'(ROUND_K));

  // RECURSION
  // The shifted state, the scaled input and the rounding carry meet in one adder per accumulator.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic              group;
      logic              decision_group;
      acc_t              power_drop;
      acc_t              power_in;
      acc_t              power_carry;
      acc_signed_t       mean_drop;
      acc_signed_t       mean_in;
      acc_signed_t       mean_carry;
      logic        [3:0] power_low;
      logic        [3:0] mean_low;

      group            = terms_i.mode == MODE_DUAL && lane >= HALF_LANES;
      update[lane]     = terms_i.update && terms_i.eligible[group];
      decision_group   = mode_q == MODE_DUAL && lane >= HALF_LANES;
      pass[lane]       = decision_i.pass[decision_group];

      power_drop       = power_q[lane] >> terms_i.beta_k;
      power_in         = (acc_t'(terms_i.zz[lane]) << up_shift) >> down_shift;
      power_low        = terms_i.zz[lane][3:0];
      mean_low         = terms_i.z[lane][3:0];
      power_carry      = acc_t'(rounded && power_low[round_bit]);
      mean_drop        = mean_q[lane] >>> terms_i.beta_k;
      mean_in          = (acc_signed_t'(terms_i.z[lane]) <<< up_shift) >>> down_shift;
      mean_carry       = acc_signed_t'(rounded && mean_low[round_bit]);

      power_next[lane] = power_q[lane] - power_drop + power_in + power_carry;
      mean_next[lane]  = mean_q[lane] - mean_drop + mean_in + mean_carry;
    end
  end

  // LIVE AND COMMITTED STATE
  // A decision commits the live state of a passing group and restores the live state of a failing
  // one. A restart clears both. Neither meets an eligible slot, because the first slots of every
  // window are blank.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q        <= '0;
      power_commit_q <= '0;
      mean_q         <= '0;
      mean_commit_q  <= '0;
      mode_q         <= MODE_SINGLE;
    end else if (terms_i.restart) begin
      power_q        <= '0;
      power_commit_q <= '0;
      mean_q         <= '0;
      mean_commit_q  <= '0;
      mode_q         <= terms_i.mode;
    end else begin
      if (terms_i.update) begin
        mode_q <= terms_i.mode;
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (decision_i.decide) begin
          if (pass[lane]) begin
            power_commit_q[lane] <= power_q[lane];
            mean_commit_q[lane]  <= mean_q[lane];
          end else begin
            power_q[lane] <= power_commit_q[lane];
            mean_q[lane]  <= mean_commit_q[lane];
          end
        end else if (update[lane]) begin
          power_q[lane] <= power_next[lane];
          mean_q[lane]  <= mean_next[lane];
        end
      end
    end
  end

  assign state_o.power = power_commit_q;
  assign state_o.mean  = mean_commit_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `TIC_OG_EST_ASSERT(
      a_beta_range,
      terms_i.update |-> terms_i.beta_k >= shift_t'(BETA_K_MIN) && terms_i.beta_k <= shift_t'(BETA_K_MAX))
  `TIC_OG_EST_ASSERT(a_decision_quiet, decision_i.decide |-> update == '0)
  `TIC_OG_EST_ASSERT(a_restart_blank, terms_i.restart |-> update == '0)

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane_checks
    `TIC_OG_EST_ASSERT(
        a_power_term,
        terms_i.update |-> int'(terms_i.z[lane]) * int'(terms_i.z[lane]) == int'(terms_i.zz[lane]))
  end
`endif

`ifndef SYNTHESIS
  `undef TIC_OG_EST_ASSERT
`endif

endmodule
