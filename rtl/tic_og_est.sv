// Recursive mean and power of every channel on the delayed slot, with a live and a committed copy.
module tic_og_est
  import tic_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  tap_terms_t     terms_i,     // slot n in the cycle before edge n + 47
    input  qual_decision_t decision_i,  // window ending on slot E, in the cycle before edge E + 48
    output og_state_t      snapshot_o   // zero after a restart
);

`ifndef SYNTHESIS
  `define TIC_OG_EST_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam int unsigned ROUND_K = ACC_FRAC + 1;  // k from which the input is rounded
  localparam int unsigned SHIFTS = BETA_K_MAX - BETA_K_MIN + 1;
  localparam int unsigned POWER_ROUNDED_W = POWER_SQ_W + 1;
  localparam int unsigned MEAN_ROUNDED_W = SAMPLE_W + 1;
  localparam int unsigned POWER_TERM_W = POWER_ROUNDED_W + ACC_FRAC - BETA_K_MIN;  // x << 12 at k = 4
  localparam int unsigned MEAN_TERM_W = MEAN_ROUNDED_W + ACC_FRAC - BETA_K_MIN;

  typedef logic [4:0] shift_t;
  typedef logic [SHIFTS-1:0] select_t;
  typedef logic [POWER_ROUNDED_W-1:0] power_rounded_t;
  typedef logic signed [MEAN_ROUNDED_W-1:0] mean_rounded_t;
  typedef logic [POWER_TERM_W-1:0] power_term_t;
  typedef logic signed [MEAN_TERM_W-1:0] mean_term_t;

  // INPUT SCALING
  // x << (16 - k) for k <= 16, and (x + 2^(k - 17)) >> (k - 16) above.
  logic                       rounded;
  shift_t                     up_shift;
  shift_t                     down_shift;
  logic           [      3:0] round;
  select_t                    beta_select;
  logic           [LANES-1:0] update;
  power_rounded_t [LANES-1:0] power_rounded;
  mean_rounded_t  [LANES-1:0] mean_rounded;

  assign rounded    = terms_i.beta_k >= shift_t'(ROUND_K);
  assign up_shift   = rounded ? '0 : shift_t'(ACC_FRAC) - terms_i.beta_k;
  assign down_shift = rounded ? terms_i.beta_k - shift_t'(ACC_FRAC) : '0;
  assign round      = rounded ? 4'(1) << (terms_i.beta_k - shift_t'(ROUND_K)) : '0;

  always_comb begin
    beta_select = '0;
    for (int unsigned index = 0; index < SHIFTS; index++) begin
      beta_select[index] = terms_i.beta_k == shift_t'(index + BETA_K_MIN);
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      update[lane] = terms_i.update && terms_i.eligible[lane_group(terms_i.mode, lane)];
      power_rounded[lane] = POWER_ROUNDED_W'(terms_i.zz[lane]) + POWER_ROUNDED_W'(round);
      mean_rounded[lane] = MEAN_ROUNDED_W'(terms_i.z[lane]) + MEAN_ROUNDED_W'(round);
    end
  end

  // TERM STAGE
  power_term_t [LANES-1:0] power_term_q;
  mean_term_t  [LANES-1:0] mean_term_q;
  select_t     [LANES-1:0] power_select_q;
  select_t     [LANES-1:0] mean_select_q;
  logic        [LANES-1:0] add_q;
  logic                    restart_q;
  mode_e                   mode_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      power_term_q[lane] <= (POWER_TERM_W'(power_rounded[lane]) << up_shift) >> down_shift;
      mean_term_q[lane]  <= (MEAN_TERM_W'(mean_rounded[lane]) <<< up_shift) >>> down_shift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_q     <= '0;
      restart_q <= 1'b0;
      mode_q    <= MODE_SINGLE;
    end else begin
      add_q     <= update;
      restart_q <= terms_i.update && terms_i.restart;
      mode_q    <= terms_i.mode;
    end
  end

  // Each accumulator has its own register copy of the select, which synthesis would otherwise merge
  // into one register steering every lane.
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_select
    tic_copy_reg #(
        .T    (select_t),
        .RESET('0)
    ) u_power_select (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (beta_select),
        .q_o   (power_select_q[lane])
    );

    tic_copy_reg #(
        .T    (select_t),
        .RESET('0)
    ) u_mean_select (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (beta_select),
        .q_o   (mean_select_q[lane])
    );
  end

  // LIVE AND COMMITTED STATE
  // A restart clears both copies before the slot's update, and the decision of the window that
  // ends on this slot follows the update.
  acc_t [LANES-1:0] power_committed;
  acc_t [LANES-1:0] mean_committed;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    logic group;
    logic commit;
    logic restore;

    assign group   = lane_group(mode_q, lane);
    assign commit  = decision_i.decide && decision_i.pass[group];
    assign restore = decision_i.decide && !decision_i.pass[group];

    tic_msd_acc #(
        .SIGNED(1'b0),
        .HELD  (1'b0)
    ) u_power (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .select_i   (power_select_q[lane]),
        .term_i     (ACC_W'(power_term_q[lane])),
        .add_i      (add_q[lane]),
        .clear_i    (restart_q),
        .commit_i   (commit),
        .restore_i  (restore),
        // verilator lint_off PINCONNECTEMPTY // no held copy without HELD
        .held_o     (),
        // verilator lint_on PINCONNECTEMPTY
        .committed_o(power_committed[lane])
    );

    tic_msd_acc #(
        .SIGNED(1'b1),
        .HELD  (1'b0)
    ) u_mean (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .select_i   (mean_select_q[lane]),
        .term_i     (acc_t'(acc_signed_t'(mean_term_q[lane]))),
        .add_i      (add_q[lane]),
        .clear_i    (restart_q),
        .commit_i   (commit),
        .restore_i  (restore),
        // verilator lint_off PINCONNECTEMPTY // no held copy without HELD
        .held_o     (),
        // verilator lint_on PINCONNECTEMPTY
        .committed_o(mean_committed[lane])
    );

    assign snapshot_o.power[lane] = power_committed[lane];
    assign snapshot_o.mean[lane]  = acc_signed_t'(mean_committed[lane]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `TIC_OG_EST_ASSERT(
      a_beta_range,
      terms_i.update |-> terms_i.beta_k >= shift_t'(BETA_K_MIN) && terms_i.beta_k <= shift_t'(BETA_K_MAX))
  `TIC_OG_EST_ASSERT(a_decision_not_with_restart, !(decision_i.decide && restart_q))
  `TIC_OG_EST_ASSERT(a_restart_quiet, restart_q |-> add_q == '0)

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane_checks
    `TIC_OG_EST_ASSERT(
        a_power_term,
        terms_i.update |-> int'(terms_i.z[lane]) * int'(terms_i.z[lane]) == int'(terms_i.zz[lane]))
  end

  `undef TIC_OG_EST_ASSERT
`endif

endmodule
