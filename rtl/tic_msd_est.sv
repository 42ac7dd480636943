// Estimator side of the MSD bank: delayed slots, eligible counts and the lane accumulators.
module tic_msd_est
  import tic_pkg::*;
#(
    localparam int unsigned LEFT_SHIFT_W  = 4,
    localparam int unsigned RIGHT_SHIFT_W = 3,
    localparam int unsigned ROUND_W       = 4
) (
    input logic clk_i,
    input logic rst_ni,
    // Slot n in the cycle after edge n + LATENCY
    input logic live_i,  // slot 0 or later
    input logic [GROUPS-1:0] eligible_i,
    input logic restart_i,
    input logic first_i,  // first slot of a window
    input logic last_i,  // last slot of a window
    input logic [GROUPS-1:0] clear_i,  // sequencer clear at this window start
    input mode_e mode_i,
    input sample_t [LANES-1:0] z_i,
    // Parameters of the window at the tap, from the cycle after edge S + 17 on
    input logic [GROUPS-1:0] block_i,
    input logic [GROUPS-1:0] window_i,  // window mode, cleared at its first slot, no 2^b limit
    input logic [ELIG_COUNT_W-1:0] block_mask_i,  // count bits at or above 2^b
    input logic [4:0] beta_k_i,
    input logic [LEFT_SHIFT_W-1:0] left_i,
    input logic [RIGHT_SHIFT_W-1:0] right_i,
    input logic [ROUND_W-1:0] round_i,
    input qual_decision_t decision_i,
    output tap_terms_t terms_o,
    output msd_state_t state_o,  // C as the last decision left it
    output msd_state_t snapshot_o  // C reads as zero after a clear
);

`ifndef SYNTHESIS
  `define TIC_MSD_EST_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  // The lanes take four stages from the end of the delay (difference, square, term, accumulator),
  // so the accumulators take slot n at edge n + LATENCY + EST_DELAY.
  localparam int unsigned LANE_STAGES = 4;
  localparam int unsigned DELAY_STAGES = EST_DELAY - LANE_STAGES;
  localparam int unsigned SHIFTS = BETA_K_MAX - BETA_K_MIN + 1;
  localparam logic [ELIG_COUNT_W-1:0] COUNT_MAX = 1 << (ELIG_COUNT_W - 1);

  typedef logic [ELIG_COUNT_W-1:0] elig_count_t;
  typedef logic [SHIFTS-1:0] select_t;

  typedef struct packed {
    logic              live;
    logic [GROUPS-1:0] eligible;
    logic              restart;
    logic              first;
    logic              last;
    logic [GROUPS-1:0] clear;
    mode_e             mode;
  } flags_t;

  // DELAY
  // Slot n leaves the delay at edge n + LATENCY + DELAY_STAGES.
  flags_t              flags_in;
  flags_t              delay_flags;
  sample_t [LANES-1:0] delay_z;
  flags_t              square_flags_q;
  flags_t              term_flags_q;

  assign flags_in = '{
          live: live_i,
          eligible: eligible_i,
          restart: restart_i,
          first: first_i,
          last: last_i,
          clear: clear_i,
          mode: mode_i
      };

  tic_est_delay #(
      .WIDTH ($bits(flags_t)),
      .STAGES(DELAY_STAGES),
      .RESET (1'b1)
  ) u_flag_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(flags_in),
      .data_o(delay_flags)
  );

  tic_est_delay #(
      .WIDTH (LANES * SAMPLE_W),
      .STAGES(DELAY_STAGES),
      .RESET (1'b0)
  ) u_z_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(z_i),
      .data_o(delay_z)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_flags_q <= '0;
      term_flags_q   <= '0;
    end else begin
      square_flags_q <= delay_flags;
      term_flags_q   <= square_flags_q;
    end
  end

  // WINDOW PARAMETERS
  // The tap has moved on by the time a window reaches the lanes, so the term stage and the
  // accumulator stage keep their own copies, each taken as the window's first slot enters it.
  logic        [       GROUPS-1:0]           term_block_q;
  logic        [       GROUPS-1:0]           term_window_q;
  logic        [              4:0]           term_beta_k_q;
  logic        [ LEFT_SHIFT_W-1:0]           term_left_q;
  logic        [RIGHT_SHIFT_W-1:0]           term_right_q;
  logic        [      ROUND_W-1:0]           term_round_q;
  elig_count_t                               term_mask_q;
  logic        [       GROUPS-1:0]           acc_block_q;
  logic        [       GROUPS-1:0]           acc_window_q;
  elig_count_t                               acc_mask_q;
  select_t     [        LANES-1:0][LAGS-1:0] acc_select_q;  // a copy per accumulator
  select_t                                   beta_select;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_block_q  <= '0;
      term_window_q <= '0;
      term_beta_k_q <= 5'(BETA_K_MIN);
      term_left_q   <= LEFT_SHIFT_W'(ACC_FRAC - BETA_K_MIN);
      term_right_q  <= '0;
      term_round_q  <= '0;
      term_mask_q   <= '0;
    end else if (square_flags_q.first) begin
      term_block_q  <= block_i;
      term_window_q <= window_i;
      term_beta_k_q <= beta_k_i;
      term_left_q   <= left_i;
      term_right_q  <= right_i;
      term_round_q  <= round_i;
      term_mask_q   <= block_mask_i;
    end
  end

  always_comb begin
    beta_select = '0;
    for (int unsigned index = 0; index < SHIFTS; index++) begin
      beta_select[index] = term_beta_k_q == 5'(index + BETA_K_MIN);
    end
  end

  logic        [GROUPS-1:0] acc_block_d;
  logic        [GROUPS-1:0] acc_window_d;
  elig_count_t              acc_mask_d;

  assign acc_block_d  = term_flags_q.first ? term_block_q : acc_block_q;
  assign acc_window_d = term_flags_q.first ? term_window_q : acc_window_q;
  assign acc_mask_d   = term_flags_q.first ? term_mask_q : acc_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_block_q  <= '0;
      acc_window_q <= '0;
      acc_mask_q   <= '0;
    end else begin
      acc_block_q  <= acc_block_d;
      acc_window_q <= acc_window_d;
      acc_mask_q   <= acc_mask_d;
    end
  end

  // Each accumulator has its own register copy of the shift select, which synthesis would otherwise
  // merge into one register per group steering every lane.
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_select
    select_t select_new;

    assign select_new = term_block_q[lane_group(term_flags_q.mode, lane)] ? '0 : beta_select;

    for (genvar lag = 0; lag < LAGS; lag++) begin : gen_lag
      tic_copy_reg #(
          .T    (select_t),
          .RESET('0)
      ) u_select (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .d_i   (term_flags_q.first ? select_new : acc_select_q[lane][lag]),
          .q_o   (acc_select_q[lane][lag])
      );
    end
  end

  // ACCUMULATOR STAGE
  // Slot n is here in the cycle before edge n + LATENCY + EST_DELAY, together with the decision of
  // the window that ends on it. Clears act first, then the update, then the decision.
  flags_t                   acc_flags_q;
  logic        [GROUPS-1:0] group_clear;
  logic        [GROUPS-1:0] count_add;
  elig_count_t [GROUPS-1:0] count_base;
  elig_count_t [GROUPS-1:0] count_next;
  elig_count_t [GROUPS-1:0] count_d;
  elig_count_t [GROUPS-1:0] count_q;
  elig_count_t [GROUPS-1:0] count_committed_q;
  logic        [GROUPS-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_flags_q <= '0;
    end else begin
      acc_flags_q <= term_flags_q;
    end
  end

  // Window mode clears a group on its window's first slot by the mode latched for that window. The
  // track level at the tap is taken one cycle before the mode and can differ from it.
  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_clear[group] = acc_flags_q.live && (acc_flags_q.restart || acc_flags_q.clear[group] ||
          (acc_flags_q.first && acc_window_q[group]));
      count_base[group] = group_clear[group] ? '0 : count_q[group];
      count_add[group] = acc_flags_q.live && acc_flags_q.eligible[group];
      count_next[group] = count_base[group] +
          elig_count_t'(count_add[group] && count_base[group] != COUNT_MAX);
    end
  end

  // COUNTS AND VALID FLAGS
  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (decision_i.decide && !decision_i.pass[group] && !group_clear[group]) begin
        count_d[group] = count_committed_q[group];
      end else begin
        count_d[group] = count_next[group];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q           <= '0;
      count_committed_q <= '0;
      valid_q           <= '0;
    end else begin
      count_q <= count_d;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        if (group_clear[group]) begin
          count_committed_q[group] <= '0;
        end else if (decision_i.decide && decision_i.pass[group]) begin
          count_committed_q[group] <= count_next[group];
        end

        if (acc_flags_q.live && acc_flags_q.restart) begin
          valid_q[group] <= 1'b0;
        end else if (decision_i.decide && decision_i.pass[group]) begin
          valid_q[group] <= 1'b1;
        end
      end
    end
  end

  // LANE ENABLES
  // The add and clear of slot n are decoded while slot n is still in the term stage, from the
  // values the accumulator stage will hold, and every accumulator takes them from its own register.
  // Decoded in the accumulator stage, behind the count compare, they reached all accumulators of a
  // lane through one net and missed the clock in the large build.
  typedef struct packed {
    logic add;
    logic clear;
  } enable_t;

  logic        [GROUPS-1:0] early_clear;
  logic        [GROUPS-1:0] early_add;
  elig_count_t [GROUPS-1:0] early_base;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      early_clear[group] = term_flags_q.live && (term_flags_q.restart ||
          term_flags_q.clear[group] || (term_flags_q.first && acc_window_d[group]));
      early_base[group] = early_clear[group] ? '0 : count_d[group];
      early_add[group] = term_flags_q.live && term_flags_q.eligible[group] &&
          (!acc_block_d[group] || acc_window_d[group] || (early_base[group] & acc_mask_d) == '0);
    end
  end

  // LANES
  sample_t [LANES-1:0] delay_prev;  // slot n - 1 beside slot n at the end of the delay
  sample_t [LANES-1:0][LAGS-1:0] partner;
  sample_t [LANES-1:0] late_z;
  logic [LANES-1:0][POWER_SQ_W-1:0] power;
  acc_t [LANES-1:0][LAGS-1:0] held;
  acc_t [LANES-1:0][LAGS-1:0] committed;

  tic_msd_pairs u_pairs (
      .z_i      (delay_z),
      .prev_i   (delay_prev),
      .mode_i   (delay_flags.mode),
      .partner_o(partner)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    logic term_recursive;
    logic early_group;
    logic acc_group;
    enable_t [LAGS-1:0] enable_q;  // a copy per accumulator
    logic [LAGS-1:0] add;
    logic [LAGS-1:0] clear;
    logic commit;
    logic restore;

    assign early_group = lane_group(term_flags_q.mode, lane);
    assign term_recursive = !term_block_q[early_group];
    assign acc_group = lane_group(acc_flags_q.mode, lane);
    assign commit = decision_i.decide && decision_i.pass[acc_group];
    assign restore = decision_i.decide && !decision_i.pass[acc_group];

    for (genvar lag = 0; lag < LAGS; lag++) begin : gen_lag
      tic_copy_reg #(
          .T    (enable_t),
          .RESET('0)
      ) u_enable (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .d_i   ('{add: early_add[early_group], clear: early_clear[early_group]}),
          .q_o   (enable_q[lag])
      );

      assign add[lag]   = enable_q[lag].add;
      assign clear[lag] = enable_q[lag].clear;
    end

    tic_msd_lane u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .z_i        (delay_z[lane]),
        .partner_i  (partner[lane]),
        .z_o        (delay_prev[lane]),
        .late_z_o   (late_z[lane]),
        .power_o    (power[lane]),
        .recursive_i(term_recursive),
        .left_i     (term_left_q),
        .right_i    (term_right_q),
        .round_i    (term_round_q),
        .select_i   (acc_select_q[lane]),
        .add_i      (add),
        .clear_i    (clear),
        .commit_i   ({LAGS{commit}}),
        .restore_i  ({LAGS{restore}}),
        .held_o     (held[lane]),
        .committed_o(committed[lane])
    );
  end

  // OUTPUTS
  assign terms_o.update   = term_flags_q.live;
  assign terms_o.eligible = term_flags_q.eligible;
  assign terms_o.restart  = term_flags_q.restart;
  assign terms_o.first    = term_flags_q.first;
  assign terms_o.mode     = term_flags_q.mode;
  assign terms_o.beta_k   = term_beta_k_q;
  assign terms_o.z        = late_z;
  assign terms_o.zz       = power;

  assign state_o.msd      = held;
  assign state_o.count    = count_committed_q;
  assign state_o.valid    = valid_q;
  assign snapshot_o.msd   = committed;
  assign snapshot_o.count = count_committed_q;
  assign snapshot_o.valid = valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reference decode
  // The enables as the accumulator stage would decode them from its own registers, which every
  // lane's copy must equal.
  logic [GROUPS-1:0] below_block;
  logic [GROUPS-1:0] group_add;  // C takes the slot

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      below_block[group] = acc_window_q[group] || (count_base[group] & acc_mask_q) == '0;
      group_add[group]   = count_add[group] && (!acc_block_q[group] || below_block[group]);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_enable_assert
    for (genvar lag = 0; lag < LAGS; lag++) begin : gen_lag
      `TIC_MSD_EST_ASSERT(a_add_copy,
                          gen_lane[lane].add[lag] == group_add[gen_lane[lane].acc_group])
      `TIC_MSD_EST_ASSERT(a_clear_copy,
                          gen_lane[lane].clear[lag] == group_clear[gen_lane[lane].acc_group])
    end
  end

  logic [GROUPS-1:0][ELIG_COUNT_W-1:0] block_adds_q;  // block-mode adds since the clear
  logic [GROUPS-1:0][ELIG_COUNT_W-1:0] block_adds_committed_q;
  logic [GROUPS-1:0][ELIG_COUNT_W-1:0] block_adds_base;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      block_adds_base[group] = group_clear[group] ? '0 : block_adds_q[group];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_adds_q           <= '0;
      block_adds_committed_q <= '0;
    end else begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        logic [ELIG_COUNT_W-1:0] next;
        next = block_adds_base[group] + ELIG_COUNT_W'(group_add[group] && acc_block_q[group]);
        if (group_clear[group]) begin
          block_adds_q[group]           <= next;
          block_adds_committed_q[group] <= '0;
        end else if (decision_i.decide && decision_i.pass[group]) begin
          block_adds_q[group]           <= next;
          block_adds_committed_q[group] <= next;
        end else if (decision_i.decide) begin
          block_adds_q[group] <= block_adds_committed_q[group];
        end else begin
          block_adds_q[group] <= next;
        end
      end
    end
  end

  // The decision lands with the last slot of its window in this stage: after that slot's update
  // and before the next slot's clears.
  `TIC_MSD_EST_ASSERT(a_decision_with_last,
                      decision_i.decide |-> acc_flags_q.live && acc_flags_q.last)
  `TIC_MSD_EST_ASSERT(a_decision_not_with_clear, !(decision_i.decide && group_clear != '0))
  `TIC_MSD_EST_ASSERT(a_clear_on_first,
                      !(acc_flags_q.live && acc_flags_q.clear != '0) || acc_flags_q.first)
  `TIC_MSD_EST_ASSERT(a_restart_on_first,
                      !(acc_flags_q.live && acc_flags_q.restart) || acc_flags_q.first)
  `TIC_MSD_EST_ASSERT(a_single_group1_idle,
                      !(acc_flags_q.eligible[1] && acc_flags_q.mode == MODE_SINGLE))
  `TIC_MSD_EST_ASSERT(a_delay_order, term_flags_q.live |-> acc_flags_q.live || term_flags_q.first)

  for (genvar group = 0; group < GROUPS; group++) begin : gen_group_assert
    `TIC_MSD_EST_ASSERT(a_count_bound, count_q[group] <= COUNT_MAX)
    `TIC_MSD_EST_ASSERT(a_block_count_bound,
                        !(group_add[group] && acc_block_q[group] && !acc_window_q[group]) ||
            block_adds_base[group] <= ~acc_mask_q)
    `TIC_MSD_EST_ASSERT(
        a_committed_count_held,
        !(group_clear[group] || decision_i.decide) |=> $stable(count_committed_q[group]))
    `TIC_MSD_EST_ASSERT(
        a_valid_rise,
        !valid_q[group] ##1 valid_q[group] |-> $past(decision_i.decide && decision_i.pass[group]))
    `TIC_MSD_EST_ASSERT(a_restart_clears,
                        acc_flags_q.live && acc_flags_q.restart |=>
                        count_committed_q[group] == '0 && !valid_q[group])
  end

  `undef TIC_MSD_EST_ASSERT
`endif

endmodule
