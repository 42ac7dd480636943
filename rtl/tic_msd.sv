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
    output msd_state_t     state_o,     // C as the last decision left it, for the schedule
    output msd_state_t     snapshot_o   // C reads as zero after a clear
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

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [ELIG_COUNT_W-1:0] elig_count_t;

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
  logic [GROUPS-1:0] near_clip;
  logic [GROUPS-1:0] group_near_clip;
  logic [GROUPS-1:0] group_slot_clip;
  logic [GROUPS-1:0] eligible;

  assign cur_single = cur_mode_q == MODE_SINGLE;
  assign near_clip = prev_clip_q | cur_clip_q | tap_clip;
  assign group_near_clip = {
    !cur_single && near_clip[1], near_clip[0] || (cur_single && near_clip[1])
  };
  assign group_slot_clip = {
    !cur_single && cur_clip_q[1], cur_clip_q[0] || (cur_single && cur_clip_q[1])
  };

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      eligible[group] = cur_live_q && cur_valid_q && !cur_disc_q[group] &&
          !group_near_clip[group] && (group == 0 || !cur_single);
    end
  end

  // WINDOW PARAMETERS
  // Latched in the cycle after edge S + 16. The estimators copy them as the window reaches them.
  logic                            start_q;
  cal_cfg_t                        window_cfg_q;
  logic        [       GROUPS-1:0] block_q;
  logic        [       GROUPS-1:0] window_q;  // plain sum of the window, no 2^b limit
  elig_count_t                     block_mask_q;  // count bits at or above 2^b
  logic        [              4:0] beta_k_q;
  logic        [ LEFT_SHIFT_W-1:0] left_q;
  logic        [RIGHT_SHIFT_W-1:0] right_q;
  logic        [      ROUND_W-1:0] round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_cfg_q <= '0;
      block_q      <= '0;
      window_q     <= '0;
      block_mask_q <= '0;
      beta_k_q     <= 5'(BETA_K_MIN);
      left_q       <= LEFT_SHIFT_W'(SHIFT_FREE_K - BETA_K_MIN);
      right_q      <= '0;
      round_q      <= '0;
      last_pos_q   <= pos_t'((1 << WINDOW_LOG2_MIN) - 1);
    end else if (start_q) begin
      window_cfg_q <= cfg_i;
      block_q      <= (cfg_i.recursive ? '0 : ctrl_i.acquire) | ctrl_i.track;
      window_q     <= ctrl_i.track;
      block_mask_q <= ~((elig_count_t'(1) << cfg_i.block_log2) - elig_count_t'(1));
      beta_k_q     <= cfg_i.beta_k;
      last_pos_q   <= pos_t'((1 << cfg_i.window_log2) - 1);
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
  // A clear requested by the sequencer waits for the next window start at the tap, and travels with
  // that slot to the estimators.
  logic [GROUPS-1:0] clear_pending_q;
  logic [GROUPS-1:0] sequencer_clear;

  assign sequencer_clear = {GROUPS{cur_first_q}} & (clear_pending_q | ctrl_i.clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pending_q <= '0;
    end else if (cur_first_q) begin
      clear_pending_q <= '0;
    end else begin
      clear_pending_q <= clear_pending_q | ctrl_i.clear;
    end
  end

  // ESTIMATORS
  tic_msd_est u_est (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .live_i      (cur_live_q),
      .eligible_i  (eligible),
      .restart_i   (cur_restart_q),
      .first_i     (cur_first_q),
      .last_i      (cur_last),
      .clear_i     (sequencer_clear),
      .mode_i      (cur_mode_q),
      .z_i         (cur_z_q),
      .block_i     (block_q),
      .window_i    (window_q),
      .block_mask_i(block_mask_q),
      .beta_k_i    (beta_k_q),
      .left_i      (left_q),
      .right_i     (right_q),
      .round_i     (round_q),
      .decision_i  (decision_i),
      .terms_o     (terms_o),
      .state_o     (state_o),
      .snapshot_o  (snapshot_o)
  );

  // TAP PAIRS
  sample_t [LANES-1:0][SUM_LAGS-1:0] sum_partner;

  tic_msd_pairs #(
      .PAIR_LAGS(SUM_LAGS)
  ) u_pairs (
      .z_i      (tap_i.data),
      .prev_i   (cur_z_q),
      .mode_i   (tap_i.meta.ctrl.mode),
      .partner_o(sum_partner)
  );

  // WINDOW SUMS
  tic_msd_sums u_sums (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tap_z_i      (tap_i.data),
      .tap_partner_i(sum_partner),
      .z_i          (cur_z_q),
      .mode_i       (cur_mode_q),
      .clip_i       (group_slot_clip),
      .first_i      (cur_first_q),
      .last_i       (cur_last),
      .sums_o       (sums_o)
  );

  logic unused_tap;
  assign unused_tap = ^{tap_i.meta.sync, tap_i.meta.ctrl.unsettled, tap_i.meta.ctrl.bank};

  // The estimators copy the window parameters long after the tap latched them, and before the
  // next window at the tap replaces them.
  if (EST_DELAY + 2 >= (1 << WINDOW_LOG2_MIN)) begin : gen_delay_check
    $error("tic_msd needs the estimator delay shorter than a window");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned WINDOW_MIN = 1 << WINDOW_LOG2_MIN;

  int unsigned since_done_q;
  int unsigned since_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_done_q  <= WINDOW_MIN;
      since_start_q <= WINDOW_MIN;
    end else begin
      since_done_q  <= window_o.done ? 1 : since_done_q + 1;
      since_start_q <= window_o.start ? 1 : since_start_q + 1;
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
  `TIC_MSD_ASSERT(a_single_group1_idle, !(eligible[1] && cur_single))

  `undef TIC_MSD_ASSERT
`endif

endmodule
