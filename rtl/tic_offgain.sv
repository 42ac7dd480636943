// Offset and gain correction of every slot and of the neighbour lanes its derivative taps reach.
module tic_offgain
  import tic_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  ingest_frame_t               frame_i,
    input  coef_set_t      [ BANKS-1:0] bank_i,
    output corr_frame_t                 frame_o,
    input  tap_terms_t                  terms_i,
    input  qual_decision_t              decision_i,
    input  og_run_t                     run_i,
    input  coef_set_t                   work_i,
    output og_state_t                   snapshot_o,      // zero after a restart
    output logic           [GROUPS-1:0] taken_o,         // eligible slots in the decided window
    output acc_t           [ LANES-1:0] window_power_o,  // W2 of the decided window
    output og_result_t                  result_o
);

`ifndef SYNTHESIS
  `define TIC_OFFGAIN_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  // Evaluated for localparams only
  // verilator coverage_off
  // Lanes of frames n-1 and n+1 that a derivative tap of some mode reaches
  function automatic logic [LANES-1:0] edge_lanes(input logic trailing);
    logic [LANES-1:0] lanes;
    lanes = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned size = HALF_LANES; size <= LANES; size = 2 * size) begin
        if (trailing ? (lane % size) >= size - FIR_REACH : (lane % size) < FIR_REACH) begin
          lanes[lane] = 1'b1;
        end
      end
    end
    return lanes;
  endfunction
  // verilator coverage_on

  localparam logic [LANES-1:0] PREV_LANES = edge_lanes(1'b1);
  localparam logic [LANES-1:0] NEXT_LANES = edge_lanes(1'b0);

  typedef struct packed {
    frame_meta_t       meta;
    logic [GROUPS-1:0] disc;
    logic [LANES-1:0]  clip;
  } side_t;

  frame_meta_t                   window_meta_q;
  logic        [      LANES-1:0] window_clip_q;
  adc_t        [      LANES-1:0] window_sample_q;
  logic                          prev_valid_q;
  mode_e                         prev_mode_q;
  offset_t     [      LANES-1:0] offset_q;
  gain_t       [      LANES-1:0] gain_q;
  logic                          disc;
  side_t       [OFFGAIN_LAT-2:0] side_q;
  corr_t       [      LANES-1:0] prev_corr;
  corr_t       [      LANES-1:0] cur_corr;
  corr_t       [      LANES-1:0] next_corr;

  // WINDOW
  // Slot n waits here for slot n+1, which is on frame_i in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_meta_q <= '0;
      window_clip_q <= '0;
      prev_valid_q  <= 1'b0;
      prev_mode_q   <= MODE_SINGLE;
    end else begin
      window_meta_q <= frame_i.meta;
      window_clip_q <= frame_i.clip;
      prev_valid_q  <= window_meta_q.valid;
      prev_mode_q   <= window_meta_q.ctrl.mode;
    end
  end

  always_ff @(posedge clk_i) begin
    window_sample_q <= frame_i.sample;
  end

  // COEFFICIENT SELECT
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      offset_q[lane] <= bank_i[frame_i.meta.ctrl.bank][lane].offset;
      gain_q[lane]   <= bank_i[window_meta_q.ctrl.bank][lane].gain;
    end
  end

  // DISCONTINUITY
  assign disc = window_meta_q.valid &&
      (!prev_valid_q || !frame_i.meta.valid || prev_mode_q != window_meta_q.ctrl.mode ||
       frame_i.meta.ctrl.mode != window_meta_q.ctrl.mode || window_meta_q.ctrl.unsettled);

  // SIDE BAND
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else begin
      side_q[0].meta <= window_meta_q;
      side_q[0].disc <= {GROUPS{disc}};
      side_q[0].clip <= window_clip_q;
      for (int unsigned stage = 1; stage < OFFGAIN_LAT - 1; stage++) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // CORRECTION
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    tic_offgain_lane u_cur (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .sample_i(window_sample_q[lane]),
        .offset_i(offset_q[lane]),
        .gain_i  (gain_q[lane]),
        .corr_o  (cur_corr[lane])
    );

    if (PREV_LANES[lane]) begin : gen_prev
      adc_t prev_sample_q;

      always_ff @(posedge clk_i) begin
        prev_sample_q <= window_sample_q[lane];
      end

      tic_offgain_lane u_prev (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .sample_i(prev_sample_q),
          .offset_i(offset_q[lane]),
          .gain_i  (gain_q[lane]),
          .corr_o  (prev_corr[lane])
      );
    end else begin : gen_no_prev
      assign prev_corr[lane] = '0;
    end

    if (NEXT_LANES[lane]) begin : gen_next
      tic_offgain_lane u_next (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .sample_i(frame_i.sample[lane]),
          .offset_i(offset_q[lane]),
          .gain_i  (gain_q[lane]),
          .corr_o  (next_corr[lane])
      );
    end else begin : gen_no_next
      assign next_corr[lane] = '0;
    end
  end

  // ESTIMATORS AND LOOPS
  tic_og_est u_est (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .terms_i   (terms_i),
      .decision_i(decision_i),
      .snapshot_o(snapshot_o)
  );

  og_win_t held_sums;
  og_win_t prev_sums;
  og_win_t sums;
  og_run_t loop_run;

  tic_og_win u_win (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .terms_i   (terms_i),
      .decision_i(decision_i),
      .held_o    (held_sums),
      .prev_o    (prev_sums),
      .taken_o   (taken_o)
  );

  tic_og_defer u_defer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .decide_i (decision_i.decide),
      .restart_i(terms_i.update && terms_i.restart),
      .run_i    (run_i),
      .held_i   (held_sums),
      .prev_i   (prev_sums),
      .run_o    (loop_run),
      .sums_o   (sums)
  );

  tic_og_loop u_loop (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .run_i   (loop_run),
      .work_i  (work_i),
      .sums_i  (sums),
      .result_o(result_o)
  );

  // OUTPUT
  assign frame_o.meta = side_q[OFFGAIN_LAT-2].meta;
  assign frame_o.disc = side_q[OFFGAIN_LAT-2].disc;
  assign frame_o.clip = side_q[OFFGAIN_LAT-2].clip;
  assign frame_o.prev = prev_corr;
  assign frame_o.cur  = cur_corr;
  assign frame_o.next = next_corr;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_window_power
    assign window_power_o[lane] = acc_t'(held_sums.power[lane]);
  end

  logic [BANKS-1:0][LANES-1:0] unused_bank;
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_unused_bank
    for (genvar lane = 0; lane < LANES; lane++) begin : gen_bank_lane
      assign unused_bank[bank][lane] = ^{bank_i[bank][lane].skew, bank_i[bank][lane].esq};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checks that look back over the pipeline start once it has run out of reset.
  logic [OFFGAIN_LAT-1:0] live_q;
  logic live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[OFFGAIN_LAT-2:0], 1'b1};
    end
  end

  assign live = live_q[OFFGAIN_LAT-1];

  // The sample stages of tic_ingest behind its input register have no reset. A reset pulse with no
  // clock edge leaves them only the two release edges of the synchronizer, which flush two of the
  // three, so invalid frames are checked for zeros once every stage has been loaded after release.
  localparam int unsigned INGEST_SAMPLE_STAGES = INGEST_LAT - 1;

  logic flushed;

  if (INGEST_SAMPLE_STAGES > OFFGAIN_LAT) begin : g_flush_check
    $error("live_q is too short to cover the ingest sample stages");
  end

  assign flushed = live_q[INGEST_SAMPLE_STAGES-1];

  `TIC_OFFGAIN_ASSERT(a_meta_known, !$isunknown(frame_i.meta))
  `TIC_OFFGAIN_ASSERT(a_invalid_frame_zero,
                      flushed && !frame_i.meta.valid |-> frame_i.sample == '0 && frame_i.clip == '0)
  `TIC_OFFGAIN_ASSERT(a_disc_groups_equal, frame_o.disc == '0 || frame_o.disc == '1)
  `TIC_OFFGAIN_ASSERT(a_disc_valid_only, !frame_o.meta.valid |-> frame_o.disc == '0)
  `TIC_OFFGAIN_ASSERT(a_meta_latency, live |-> frame_o.meta == $past(frame_i.meta, OFFGAIN_LAT))
  `TIC_OFFGAIN_ASSERT(a_clip_latency, live |-> frame_o.clip == $past(frame_i.clip, OFFGAIN_LAT))

  `undef TIC_OFFGAIN_ASSERT
`endif

endmodule
