// Ungated window sums per lane and per group for window qualification.
module tic_msd_sums
  import tic_pkg::*;
#(
    localparam int unsigned SUM_LAGS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    // slot n on the tap, in the cycle before edge n + LATENCY
    input sample_t [LANES-1:0] tap_z_i,
    input sample_t [LANES-1:0][SUM_LAGS-1:0] tap_partner_i,  // z of lane c - L
    // slot n, registered at edge n + LATENCY
    input sample_t [LANES-1:0] z_i,
    input mode_e mode_i,
    input logic [GROUPS-1:0] clip_i,  // a lane of the group clipped
    input logic first_i,  // first slot of a window
    input logic last_i,  // last slot of a window
    output window_sums_t sums_o
);

`ifndef SYNTHESIS
  `define TIC_MSD_SUMS_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  // Every group sum of slot n is added at edge n + CAL_SUMS, so the last slot of a window lands
  // in the output registers exactly when the window is reported done.
  localparam int unsigned FLAG_DELAY = CAL_SUMS - LATENCY - 1;
  localparam int unsigned POWER_STAGES = CAL_SUMS - LATENCY - 1;
  localparam int unsigned DIFF_STAGES = CAL_SUMS - LATENCY - 2;
  localparam int unsigned DIFF_TREE_W = DIFF_SQ_W + LANE_W;
  localparam int unsigned POWER_TREE_W = POWER_SQ_W + LANE_W;

  typedef logic signed [LANE_SUM_W-1:0] lane_sum_t;
  typedef logic [LANE_SQ_SUM_W-1:0] lane_sq_sum_t;
  typedef logic [WSUM_W-1:0] wsum_t;

  // SAMPLE TERMS
  // The square is taken of the magnitude of the difference, which is below 2^16, so an unsigned
  // 16-bit squarer does the work. ABC's speed script stopped on an internal assertion while mapping
  // the signed 17-bit squarers of the large build.
  localparam int unsigned DIFF_W = SAMPLE_W + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [SAMPLE_W-1:0] magnitude_t;

  logic       [LANES-1:0][POWER_SQ_W-1:0]                power_q;
  diff_t      [LANES-1:0][  SUM_LAGS-1:0]                forward;  // z[c] - z[c-L]
  diff_t      [LANES-1:0][  SUM_LAGS-1:0]                backward;  // z[c-L] - z[c]
  magnitude_t [LANES-1:0][  SUM_LAGS-1:0]                magnitude_q;
  logic       [LANES-1:0][  SUM_LAGS-1:0][DIFF_SQ_W-1:0] diff_sq_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned lag = 0; lag < SUM_LAGS; lag++) begin
        forward[lane][lag]  = DIFF_W'(tap_z_i[lane]) - DIFF_W'(tap_partner_i[lane][lag]);
        backward[lane][lag] = DIFF_W'(tap_partner_i[lane][lag]) - DIFF_W'(tap_z_i[lane]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      power_q[lane] <= POWER_SQ_W'(tap_z_i[lane] * tap_z_i[lane]);
      for (int unsigned lag = 0; lag < SUM_LAGS; lag++) begin
        magnitude_q[lane][lag] <= forward[lane][lag][DIFF_W-1] ?
            magnitude_t'(backward[lane][lag]) : magnitude_t'(forward[lane][lag]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned lag = 0; lag < SUM_LAGS; lag++) begin
        diff_sq_q[lane][lag] <=
            DIFF_SQ_W'(magnitude_q[lane][lag]) * DIFF_SQ_W'(magnitude_q[lane][lag]);
      end
    end
  end

  // LANE SUMS
  // A lane's sums are final one cycle after its last slot and are held from then on, well ahead
  // of the group sums.
  lane_sum_t    [LANES-1:0] lane_sum_q;
  lane_sq_sum_t [LANES-1:0] lane_sq_sum_q;
  lane_sum_t    [LANES-1:0] lane_sum_out_q;
  lane_sq_sum_t [LANES-1:0] lane_sq_sum_out_q;
  lane_sum_t    [LANES-1:0] lane_sum;
  lane_sq_sum_t [LANES-1:0] lane_sq_sum;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_sum[lane] = (first_i ? '0 : lane_sum_q[lane]) + LANE_SUM_W'(z_i[lane]);
      lane_sq_sum[lane] = (first_i ? '0 : lane_sq_sum_q[lane]) + LANE_SQ_SUM_W'(power_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_sum_q        <= '0;
      lane_sq_sum_q     <= '0;
      lane_sum_out_q    <= '0;
      lane_sq_sum_out_q <= '0;
    end else begin
      lane_sum_q    <= lane_sum;
      lane_sq_sum_q <= lane_sq_sum;
      if (last_i) begin
        lane_sum_out_q    <= lane_sum;
        lane_sq_sum_out_q <= lane_sq_sum;
      end
    end
  end

  // PER-SLOT GROUP SUMS
  mode_e                                diff_mode_q;
  logic  [ LANES-1:0][   DIFF_SQ_W-1:0] diff_sq_lag1;
  logic  [ LANES-1:0][   DIFF_SQ_W-1:0] diff_sq_lag2;
  logic  [GROUPS-1:0][ DIFF_TREE_W-1:0] slot_c1;
  logic  [GROUPS-1:0][ DIFF_TREE_W-1:0] slot_c2;
  logic  [GROUPS-1:0][POWER_TREE_W-1:0] slot_p;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_mode_q <= MODE_SINGLE;
    end else begin
      diff_mode_q <= mode_i;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      diff_sq_lag1[lane] = diff_sq_q[lane][0];
      diff_sq_lag2[lane] = diff_sq_q[lane][1];
    end
  end

  tic_msd_tree #(
      .IN_W  (DIFF_SQ_W),
      .STAGES(DIFF_STAGES)
  ) u_tree_c1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .term_i(diff_sq_lag1),
      .mode_i(diff_mode_q),
      .sum_o (slot_c1)
  );

  tic_msd_tree #(
      .IN_W  (DIFF_SQ_W),
      .STAGES(DIFF_STAGES)
  ) u_tree_c2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .term_i(diff_sq_lag2),
      .mode_i(diff_mode_q),
      .sum_o (slot_c2)
  );

  tic_msd_tree #(
      .IN_W  (POWER_SQ_W),
      .STAGES(POWER_STAGES)
  ) u_tree_p (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .term_i(power_q),
      .mode_i(mode_i),
      .sum_o (slot_p)
  );

  // FLAG ALIGNMENT
  typedef struct packed {
    logic              first;
    logic              last;
    logic [GROUPS-1:0] clip;
  } flags_t;

  flags_t flags_in;
  flags_t group_flags;

  assign flags_in = '{first: first_i, last: last_i, clip: clip_i};

  tic_est_delay #(
      .WIDTH ($bits(flags_t)),
      .STAGES(FLAG_DELAY),
      .RESET (1'b1)
  ) u_flag_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(flags_in),
      .data_o(group_flags)
  );

  // GROUP SUMS
  wsum_t       [GROUPS-1:0] sum_c1_q;
  wsum_t       [GROUPS-1:0] sum_c2_q;
  wsum_t       [GROUPS-1:0] sum_p_q;
  count_t      [GROUPS-1:0] clips_q;
  wsum_t       [GROUPS-1:0] sum_c1;
  wsum_t       [GROUPS-1:0] sum_c2;
  wsum_t       [GROUPS-1:0] sum_p;
  count_t      [GROUPS-1:0] clips;
  group_sums_t [GROUPS-1:0] group_out_q;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      count_t clip_base;
      sum_c1[group] = (group_flags.first ? '0 : sum_c1_q[group]) + WSUM_W'(slot_c1[group]);
      sum_c2[group] = (group_flags.first ? '0 : sum_c2_q[group]) + WSUM_W'(slot_c2[group]);
      sum_p[group] = (group_flags.first ? '0 : sum_p_q[group]) + WSUM_W'(slot_p[group]);
      clip_base = group_flags.first ? '0 : clips_q[group];
      clips[group] = clip_base + count_t'(group_flags.clip[group] && clip_base != '1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_c1_q    <= '0;
      sum_c2_q    <= '0;
      sum_p_q     <= '0;
      clips_q     <= '0;
      group_out_q <= '0;
    end else begin
      sum_c1_q <= sum_c1;
      sum_c2_q <= sum_c2;
      sum_p_q  <= sum_p;
      clips_q  <= clips;
      if (group_flags.last) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          group_out_q[group] <= '{
              sum_c1: sum_c1[group],
              sum_c2: sum_c2[group],
              sum_p: sum_p[group],
              clips: clips[group]
          };
        end
      end
    end
  end

  assign sums_o.group  = group_out_q;
  assign sums_o.sum_z  = lane_sum_out_q;
  assign sums_o.sum_zz = lane_sq_sum_out_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `TIC_MSD_SUMS_ASSERT(a_flags_known, !$isunknown({first_i, last_i, clip_i}))
  `TIC_MSD_SUMS_ASSERT(a_first_not_last, !(first_i && last_i))
  `TIC_MSD_SUMS_ASSERT(a_group_out_held, !group_flags.last |=> $stable(group_out_q))
  `TIC_MSD_SUMS_ASSERT(a_lane_sum_held, !last_i |=> $stable(lane_sum_out_q))
  `TIC_MSD_SUMS_ASSERT(a_lane_square_held, !last_i |=> $stable(lane_sq_sum_out_q))

  `undef TIC_MSD_SUMS_ASSERT
`endif

endmodule
