// Fractional-delay skew correction of every lane from its group's derivative FIRs.
module tic_fdcorr
  import tic_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  corr_frame_t             frame_i,
    input  coef_set_t   [BANKS-1:0] bank_i,
    output out_frame_t              frame_o
);

  localparam int unsigned TAPS = 2 * FIR_REACH + 1;
  localparam int unsigned SOURCES = 3 * LANES;  // prev, cur and next lanes in that order

  // Evaluated for localparams only
  // verilator coverage_off
  // Index into source of one window tap, which crosses into frame n-1 or n+1 at a group edge
  function automatic int unsigned tap_source(input int unsigned lane, input int unsigned tap,
                                             input int unsigned size);
    int unsigned first;
    int position;
    first = lane - lane % size;
    position = int'(lane % size) + int'(tap) - int'(FIR_REACH);
    if (position < 0) begin
      return first + size + position;
    end else if (position >= int'(size)) begin
      return 2 * LANES + first + position - size;
    end
    return LANES + first + position;
  endfunction

  function automatic logic [SOURCES-1:0] used_sources();
    logic [SOURCES-1:0] used;
    used = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned tap = 0; tap < TAPS; tap++) begin
        used[tap_source(lane, tap, LANES)] = 1'b1;
        used[tap_source(lane, tap, HALF_LANES)] = 1'b1;
      end
    end
    return used;
  endfunction
  // verilator coverage_on

  localparam logic [SOURCES-1:0] USED = used_sources();

  // The register decode and the loops keep every bank skew in range, so the clamp never acts
  // verilator coverage_off
  function automatic skew_t clamp(input skew_t skew);
    return skew > SKEW_MAX ? SKEW_MAX : skew < SKEW_MIN ? SKEW_MIN : skew;
  endfunction
  // verilator coverage_on

  typedef struct packed {
    frame_meta_t       meta;
    logic [GROUPS-1:0] disc;
    logic [LANES-1:0]  clip;
  } side_t;

  corr_t   [   SOURCES-1:0]           source;
  logic                               dual;
  corr_t   [     LANES-1:0][TAPS-1:0] window;
  side_t   [FDCORR_LAT-1:0]           side_q;
  skew_t   [     LANES-1:0]           skew_q;
  esq_t    [     LANES-1:0]           esq_q;
  d1_t     [     LANES-1:0]           d1;
  d2_t     [     LANES-1:0]           d2;
  corr_t   [     LANES-1:0]           centre;
  sample_t [     LANES-1:0]           data;

  // NEIGHBOUR SELECT
  // A lane within reach of a group edge takes different neighbours in each mode.
  assign source = {frame_i.next, frame_i.cur, frame_i.prev};
  assign dual   = frame_i.meta.ctrl.mode == MODE_DUAL;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_window
    for (genvar tap = 0; tap < TAPS; tap++) begin : gen_tap
      localparam int unsigned SINGLE_SOURCE = tap_source(lane, tap, LANES);
      localparam int unsigned DUAL_SOURCE = tap_source(lane, tap, HALF_LANES);

      if (SINGLE_SOURCE == DUAL_SOURCE) begin : gen_fixed
        assign window[lane][tap] = source[SINGLE_SOURCE];
      end else begin : gen_mode
        assign window[lane][tap] = dual ? source[DUAL_SOURCE] : source[SINGLE_SOURCE];
      end
    end
  end

  // SIDE BAND
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else begin
      side_q[0].meta <= frame_i.meta;
      side_q[0].disc <= frame_i.disc;
      side_q[0].clip <= frame_i.clip;
      for (int unsigned stage = 1; stage < FDCORR_LAT; stage++) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // COEFFICIENT SELECT
  // The slot in the second derivative stage selects, so that d and e meet its derivatives.
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      skew_q[lane] <= clamp(bank_i[side_q[1].meta.ctrl.bank][lane].skew);
      esq_q[lane]  <= bank_i[side_q[1].meta.ctrl.bank][lane].esq;
    end
  end

  // CORRECTION
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    tic_fd_fir u_fir (
        .clk_i   (clk_i),
        .window_i(window[lane]),
        .d1_o    (d1[lane]),
        .d2_o    (d2[lane]),
        .centre_o(centre[lane])
    );

    tic_fd_lane u_lane (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .d1_i    (d1[lane]),
        .d2_i    (d2[lane]),
        .centre_i(centre[lane]),
        .skew_i  (skew_q[lane]),
        .esq_i   (esq_q[lane]),
        .sample_o(data[lane])
    );
  end

  // OUTPUT
  assign frame_o.meta = side_q[FDCORR_LAT-1].meta;
  assign frame_o.disc = side_q[FDCORR_LAT-1].disc;
  assign frame_o.clip = side_q[FDCORR_LAT-1].clip;
  assign frame_o.data = data;

  logic [SOURCES-1:0] unused_source;
  for (genvar index = 0; index < SOURCES; index++) begin : gen_unused_source
    assign unused_source[index] = USED[index] ? 1'b0 : ^source[index];
  end

  logic [BANKS-1:0][LANES-1:0] unused_bank;
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_unused_bank
    for (genvar lane = 0; lane < LANES; lane++) begin : gen_bank_lane
      assign unused_bank[bank][lane] = ^{bank_i[bank][lane].offset, bank_i[bank][lane].gain};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator coverage_off
  function automatic sample_t saturate(input corr_t value);
    if (value > corr_t'(32767)) begin
      return sample_t'(32767);
    end else if (value < corr_t'(-32768)) begin
      return sample_t'(-32768);
    end
    return sample_t'(value);
  endfunction
  // verilator coverage_on

  `define TIC_FDCORR_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  // Checks that look back over the pipeline start once it has run out of reset.
  logic [FDCORR_LAT-1:0] live_q;
  logic                  live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[FDCORR_LAT-2:0], 1'b1};
    end
  end

  assign live = live_q[FDCORR_LAT-1];

  `TIC_FDCORR_ASSERT(a_meta_in_known, !$isunknown(frame_i.meta))
  `TIC_FDCORR_ASSERT(a_meta_out_known, !$isunknown(frame_o.meta))
  `TIC_FDCORR_ASSERT(a_meta_latency, live |-> frame_o.meta == $past(frame_i.meta, FDCORR_LAT))
  `TIC_FDCORR_ASSERT(a_disc_latency, live |-> frame_o.disc == $past(frame_i.disc, FDCORR_LAT))
  `TIC_FDCORR_ASSERT(a_clip_latency, live |-> frame_o.clip == $past(frame_i.clip, FDCORR_LAT))

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane_check
    `TIC_FDCORR_ASSERT(a_zero_skew_passes,
                       live && $past(
                           skew_q[lane] == '0 && esq_q[lane] == '0, 3
                       ) |-> frame_o.data[lane] == $past(
                           saturate(frame_i.cur[lane]), FDCORR_LAT
                       ))
  end

  `undef TIC_FDCORR_ASSERT
`endif

endmodule
