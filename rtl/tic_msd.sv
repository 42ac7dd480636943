// MSD bank of the calibration plane, with its window counter, eligibility and ungated sums.
module tic_msd
  import tic_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  out_frame_t     tap_i,
    input  cal_cfg_t       cfg_i,
    input  msd_ctrl_t      ctrl_i,
    input  qual_decision_t decision_i,
    output window_t        window_o,
    output window_sums_t   sums_o,
    output tap_terms_t     terms_o,
    output msd_state_t     state_o
);

`ifndef SYNTHESIS
  `define TIC_MSD_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam int unsigned POS_W = WINDOW_LOG2_MAX;
  localparam int unsigned BOOT_W = $clog2(LATENCY + 1);
  localparam int unsigned DONE_DELAY = CAL_SUMS - LATENCY;
  localparam int unsigned SUM_LAGS = 2;
  localparam int unsigned LEFT_SHIFT_W = 4;
  localparam int unsigned RIGHT_SHIFT_W = 3;
  localparam int unsigned ROUND_W = 4;
  localparam int unsigned SHIFT_FREE_K = ACC_FRAC;  // largest k with a plain left shift
  localparam logic [ELIG_COUNT_W-1:0] COUNT_MAX = 1 << (ELIG_COUNT_W - 1);

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [ELIG_COUNT_W-1:0] elig_count_t;

  // Group of a logical lane in a mode
  function automatic logic lane_group(input int unsigned lane, input mode_e mode);
    return mode == MODE_DUAL && lane >= HALF_LANES;
  endfunction

  // TAP
  // tap_i holds slot n in the cycle before edge n + LATENCY. Slot 0 is the first slot after reset.
  logic [BOOT_W-1:0] boot_q;
  logic              tap_live;
  logic [GROUPS-1:0] tap_clip;  // [0] lower half of the lanes, [1] upper half

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q <= '0;
    end else if (!tap_live) begin
      boot_q <= boot_q + BOOT_W'(1);
    end
  end

  assign tap_live = boot_q == BOOT_W'(LATENCY);
  assign tap_clip = {|tap_i.clip[LANES-1:HALF_LANES], |tap_i.clip[HALF_LANES-1:0]};

  // WINDOW COUNTER
  logic                 cur_live_q;  // stage 1 holds slot 0 or later
  logic                 cur_first_q;
  logic                 cur_restart_q;
  logic                 cur_valid_q;
  mode_e                cur_mode_q;
  gen_t                 cur_gen_q;
  logic    [GROUPS-1:0] cur_disc_q;
  logic    [GROUPS-1:0] cur_clip_q;
  logic    [GROUPS-1:0] prev_clip_q;
  pos_t                 cur_pos_q;
  pos_t                 last_pos_q;  // W - 1 of the running window
  sample_t [ LANES-1:0] cur_z_q;
  logic                 cur_last;
  logic                 tap_first;

  assign cur_last  = cur_live_q && cur_pos_q == last_pos_q;
  assign tap_first = tap_live && (!cur_live_q || cur_last || tap_i.meta.ctrl.restart);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_live_q    <= 1'b0;
      cur_first_q   <= 1'b0;
      cur_restart_q <= 1'b0;
      cur_valid_q   <= 1'b0;
      cur_mode_q    <= MODE_SINGLE;
      cur_gen_q     <= '0;
      cur_disc_q    <= '0;
      cur_clip_q    <= '0;
      prev_clip_q   <= '0;
      cur_pos_q     <= '0;
      cur_z_q       <= '0;
    end else begin
      cur_live_q    <= tap_live;
      cur_first_q   <= tap_first;
      cur_restart_q <= tap_live && tap_i.meta.ctrl.restart;
      cur_valid_q   <= tap_live && tap_i.meta.valid;
      cur_mode_q    <= tap_i.meta.ctrl.mode;
      cur_gen_q     <= tap_i.meta.ctrl.gen;
      cur_disc_q    <= tap_i.disc;
      cur_clip_q    <= tap_clip;
      prev_clip_q   <= cur_clip_q;
      cur_pos_q     <= tap_first ? '0 : cur_pos_q + pos_t'(cur_live_q);
      cur_z_q       <= tap_i.data;
    end
  end

  // ELIGIBILITY
  // Slot n is decided while slot n + 1 is on the tap, which gives the clip lookahead.
  logic              cur_single;
  logic              cur_blank;
  logic [GROUPS-1:0] near_clip;
  logic [GROUPS-1:0] group_near_clip;
  logic [GROUPS-1:0] group_slot_clip;
  logic [GROUPS-1:0] eligible;

  assign cur_single = cur_mode_q == MODE_SINGLE;
  assign cur_blank = cur_pos_q < pos_t'(QUAL_BLANK);
  assign near_clip = prev_clip_q | cur_clip_q | tap_clip;
  assign group_near_clip = {
    !cur_single && near_clip[1], near_clip[0] || (cur_single && near_clip[1])
  };
  assign group_slot_clip = {
    !cur_single && cur_clip_q[1], cur_clip_q[0] || (cur_single && cur_clip_q[1])
  };

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      eligible[group] = cur_live_q && cur_valid_q && !cur_blank && !cur_disc_q[group] &&
          !group_near_clip[group] && (group == 0 || !cur_single);
    end
  end

  // WINDOW PARAMETERS
  // Latched in the cycle after edge S + 16, so every shift below is static over a window.
  logic                            start_q;
  cal_cfg_t                        window_cfg_q;
  mode_e                           window_mode_q;
  logic        [       GROUPS-1:0] block_q;
  elig_count_t                     block_mask_q;  // count bits at or above 2^b
  logic        [              4:0] beta_k_q;
  logic        [ LEFT_SHIFT_W-1:0] left_q;
  logic        [RIGHT_SHIFT_W-1:0] right_q;
  logic        [      ROUND_W-1:0] round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_cfg_q  <= '0;
      window_mode_q <= MODE_SINGLE;
      block_q       <= '0;
      block_mask_q  <= '0;
      beta_k_q      <= 5'(BETA_K_MIN);
      left_q        <= LEFT_SHIFT_W'(SHIFT_FREE_K - BETA_K_MIN);
      right_q       <= '0;
      round_q       <= '0;
      last_pos_q    <= pos_t'((1 << WINDOW_LOG2_MIN) - 1);
    end else if (start_q) begin
      window_cfg_q  <= cfg_i;
      window_mode_q <= cur_mode_q;
      block_q       <= ctrl_i.block;
      block_mask_q  <= ~((elig_count_t'(1) << cfg_i.block_log2) - elig_count_t'(1));
      beta_k_q      <= cfg_i.beta_k;
      last_pos_q    <= pos_t'((1 << cfg_i.window_log2) - 1);
      if (cfg_i.beta_k > 5'(SHIFT_FREE_K)) begin
        left_q  <= '0;
        right_q <= RIGHT_SHIFT_W'(cfg_i.beta_k - 5'(SHIFT_FREE_K));
        round_q <= ROUND_W'(1) << (cfg_i.beta_k - 5'(SHIFT_FREE_K + 1));
      end else begin
        left_q  <= LEFT_SHIFT_W'(5'(SHIFT_FREE_K) - cfg_i.beta_k);
        right_q <= '0;
        round_q <= '0;
      end
    end
  end

  // WINDOW EVENTS
  logic                      restart_q;
  logic     [DONE_DELAY-1:0] done_q;
  cal_cfg_t                  ended_cfg_q;
  mode_e                     ended_mode_q;
  gen_t                      ended_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q      <= 1'b0;
      restart_q    <= 1'b0;
      done_q       <= '0;
      ended_cfg_q  <= '0;
      ended_mode_q <= MODE_SINGLE;
      ended_gen_q  <= '0;
    end else begin
      start_q   <= cur_first_q;
      restart_q <= cur_restart_q;
      done_q    <= {done_q[DONE_DELAY-2:0], cur_last};
      if (cur_last) begin
        ended_cfg_q  <= window_cfg_q;
        ended_mode_q <= cur_mode_q;
        ended_gen_q  <= cur_gen_q;
      end
    end
  end

  assign window_o.start   = start_q;
  assign window_o.done    = done_q[DONE_DELAY-1];
  assign window_o.restart = restart_q;
  assign window_o.mode    = ended_mode_q;
  assign window_o.gen     = ended_gen_q;
  assign window_o.cfg     = ended_cfg_q;

  // CLEARS
  // A clear requested by the sequencer waits for the next window start, and a restart clears both
  // groups. Both act at edge S + 16 and drop the slots of the old window still in the pipeline.
  logic [GROUPS-1:0] clear_pending_q;
  logic [GROUPS-1:0] sequencer_clear;
  logic [GROUPS-1:0] group_clear;

  assign sequencer_clear = {GROUPS{cur_first_q}} & (clear_pending_q | ctrl_i.clear);
  assign group_clear = sequencer_clear | {GROUPS{cur_restart_q}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pending_q <= '0;
    end else if (cur_first_q) begin
      clear_pending_q <= '0;
    end else begin
      clear_pending_q <= clear_pending_q | ctrl_i.clear;
    end
  end

  // UPDATE PIPELINE
  // Eligibility follows the lanes' terms: the square at edge n + 16, the shaped term at n + 17
  // and the accumulator and count at n + 18.
  logic  [GROUPS-1:0] elig_q;
  mode_e              elig_mode_q;
  logic  [GROUPS-1:0] add_elig_q;
  mode_e              add_mode_q;
  logic  [GROUPS-1:0] below_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_q      <= '0;
      elig_mode_q <= MODE_SINGLE;
      add_elig_q  <= '0;
      add_mode_q  <= MODE_SINGLE;
    end else begin
      elig_q      <= eligible;
      elig_mode_q <= cur_mode_q;
      add_elig_q  <= elig_q & ~group_clear;
      add_mode_q  <= elig_mode_q;
    end
  end

  // COUNTS AND VALID FLAGS
  elig_count_t [GROUPS-1:0] count_q;
  elig_count_t [GROUPS-1:0] count_committed_q;
  logic        [GROUPS-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q           <= '0;
      count_committed_q <= '0;
      valid_q           <= '0;
    end else begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        if (group_clear[group]) begin
          count_q[group]           <= '0;
          count_committed_q[group] <= '0;
        end else if (decision_i.decide && decision_i.pass[group]) begin
          count_committed_q[group] <= count_q[group];
        end else if (decision_i.decide) begin
          count_q[group] <= count_committed_q[group];
        end else if (add_elig_q[group] && count_q[group] != COUNT_MAX) begin
          count_q[group] <= count_q[group] + elig_count_t'(1);
        end

        if (cur_restart_q) begin
          valid_q[group] <= 1'b0;
        end else if (decision_i.decide && decision_i.pass[group]) begin
          valid_q[group] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      below_block[group] = (count_q[group] & block_mask_q) == '0;
    end
  end

  // LANES
  logic [LANES-1:0][POWER_SQ_W-1:0]                power;
  logic [LANES-1:0][  SUM_LAGS-1:0][DIFF_SQ_W-1:0] diff_sq;
  acc_t [LANES-1:0][      LAGS-1:0]                committed;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    sample_t [LAGS-1:0] partner;
    logic               recursive;
    logic               add_group;  // group of the slot in the accumulator stage
    logic               add;
    logic               clear;
    logic               commit;
    logic               restore;

    // Lane c - L of the same slot, or for a wrap pair lane c - L + K of the previous slot, which
    // stage 1 still holds. K follows the mode of the slot on the tap.
    for (genvar lag = 0; lag < LAGS; lag++) begin : gen_partner
      localparam int unsigned DISTANCE = lag + 1;

      if (lane % HALF_LANES >= DISTANCE) begin : gen_inside
        assign partner[lag] = tap_i.data[lane-DISTANCE];
      end else if (lane < HALF_LANES) begin : gen_wrap_low
        assign partner[lag] = tap_i.meta.ctrl.mode == MODE_SINGLE ?
            cur_z_q[lane+LANES-DISTANCE] : cur_z_q[lane+HALF_LANES-DISTANCE];
      end else begin : gen_wrap_high
        assign partner[lag] = tap_i.meta.ctrl.mode == MODE_SINGLE ?
            tap_i.data[lane-DISTANCE] : cur_z_q[lane+HALF_LANES-DISTANCE];
      end
    end

    assign recursive = !block_q[lane_group(lane, window_mode_q)];
    assign add_group = lane_group(lane, add_mode_q);
    assign add = add_elig_q[add_group] && (recursive || below_block[add_group]);
    assign clear = cur_restart_q || sequencer_clear[lane_group(lane, cur_mode_q)];
    assign commit = decision_i.decide && decision_i.pass[lane_group(lane, ended_mode_q)];
    assign restore = decision_i.decide && !decision_i.pass[lane_group(lane, ended_mode_q)];

    tic_msd_lane u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .z_i        (tap_i.data[lane]),
        .partner_i  (partner),
        .power_o    (power[lane]),
        .diff_sq_o  (diff_sq[lane]),
        .recursive_i(recursive),
        .beta_k_i   (beta_k_q),
        .left_i     (left_q),
        .right_i    (right_q),
        .round_i    (round_q),
        .add_i      (add),
        .clear_i    (clear),
        .commit_i   (commit),
        .restore_i  (restore),
        .committed_o(committed[lane])
    );
  end

  // WINDOW SUMS
  tic_msd_sums u_sums (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .z_i      (cur_z_q),
      .power_i  (power),
      .mode_i   (cur_mode_q),
      .clip_i   (group_slot_clip),
      .first_i  (cur_first_q),
      .last_i   (cur_last),
      .diff_sq_i(diff_sq),
      .sums_o   (sums_o)
  );

  // OUTPUTS
  assign terms_o.update   = cur_live_q;
  assign terms_o.eligible = eligible;
  assign terms_o.restart  = cur_restart_q;
  assign terms_o.mode     = cur_mode_q;
  assign terms_o.beta_k   = beta_k_q;
  assign terms_o.z        = cur_z_q;
  assign terms_o.zz       = power;

  assign state_o.msd      = committed;
  assign state_o.count    = count_committed_q;
  assign state_o.valid    = valid_q;

  logic unused_tap;
  assign unused_tap = ^{tap_i.meta.sync, tap_i.meta.ctrl.unsettled, tap_i.meta.ctrl.bank};

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned WINDOW_MIN = 1 << WINDOW_LOG2_MIN;

  int unsigned                                since_done_q;
  int unsigned                                since_start_q;
  logic        [GROUPS-1:0][ELIG_COUNT_W-1:0] block_adds_q;  // block-mode adds since the clear
  logic        [GROUPS-1:0][ELIG_COUNT_W-1:0] block_adds_committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_done_q           <= WINDOW_MIN;
      since_start_q          <= WINDOW_MIN;
      block_adds_q           <= '0;
      block_adds_committed_q <= '0;
    end else begin
      since_done_q  <= window_o.done ? 1 : since_done_q + 1;
      since_start_q <= window_o.start ? 1 : since_start_q + 1;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        if (group_clear[group]) begin
          block_adds_q[group]           <= '0;
          block_adds_committed_q[group] <= '0;
        end else if (decision_i.decide && decision_i.pass[group]) begin
          block_adds_committed_q[group] <= block_adds_q[group];
        end else if (decision_i.decide) begin
          block_adds_q[group] <= block_adds_committed_q[group];
        end else if (add_elig_q[group] && block_q[group] && below_block[group]) begin
          block_adds_q[group] <= block_adds_q[group] + 1'b1;
        end
      end
    end
  end

  logic window_log2_ok;
  logic beta_k_ok;
  logic block_log2_ok;

  assign window_log2_ok = cfg_i.window_log2 >= 5'(WINDOW_LOG2_MIN) &&
      cfg_i.window_log2 <= 5'(WINDOW_LOG2_MAX);
  assign beta_k_ok = cfg_i.beta_k >= 5'(BETA_K_MIN) && cfg_i.beta_k <= 5'(BETA_K_MAX);
  assign block_log2_ok = cfg_i.block_log2 >= 5'(BLOCK_LOG2_MIN) &&
      cfg_i.block_log2 <= 5'(BLOCK_LOG2_MAX);

  `TIC_MSD_ASSERT(a_tap_meta_known, !$isunknown(tap_i.meta))
  `TIC_MSD_ASSERT(a_controls_known, !$isunknown({ctrl_i, decision_i}))
  `TIC_MSD_ASSERT(a_invalid_tap_quiet, !tap_i.meta.valid |-> tap_i.clip == '0 && tap_i.disc == '0)
  `TIC_MSD_ASSERT(a_done_spacing, !window_o.done || since_done_q >= WINDOW_MIN)
  `TIC_MSD_ASSERT(a_start_spacing,
                  !(window_o.start && !window_o.restart) || since_start_q >= WINDOW_MIN)
  `TIC_MSD_ASSERT(a_done_after_start, window_o.done |-> $past(window_o.start, DONE_DELAY - 2))
  `TIC_MSD_ASSERT(a_restart_starts, window_o.restart |-> window_o.start)
  `TIC_MSD_ASSERT(a_window_params_in_range,
                  !start_q || (window_log2_ok && beta_k_ok && block_log2_ok))
  `TIC_MSD_ASSERT(a_no_update_at_decision, !decision_i.decide || add_elig_q == '0)
  `TIC_MSD_ASSERT(a_single_group1_idle, !(elig_q[1] && elig_mode_q == MODE_SINGLE))

  for (genvar group = 0; group < GROUPS; group++) begin : gen_group_assert
    `TIC_MSD_ASSERT(a_count_bound, count_q[group] <= COUNT_MAX)
    `TIC_MSD_ASSERT(a_block_count_bound,
                    !(add_elig_q[group] && block_q[group] && below_block[group]) ||
                    block_adds_q[group] < (1 << window_cfg_q.block_log2))
    `TIC_MSD_ASSERT(
        a_committed_count_held,
        !(group_clear[group] || decision_i.decide) |=> $stable(count_committed_q[group]))
    `TIC_MSD_ASSERT(
        a_valid_rise,
        !valid_q[group] ##1 valid_q[group] |-> $past(decision_i.decide && decision_i.pass[group]))
    `TIC_MSD_ASSERT(
        a_restart_clears,
        cur_restart_q |=> count_q[group] == '0 && count_committed_q[group] == '0 && !valid_q[group])
  end

  `undef TIC_MSD_ASSERT
`endif

endmodule
