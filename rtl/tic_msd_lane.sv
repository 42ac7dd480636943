// Squared differences and the live and committed MSD accumulators of one lane, on the delayed slot.
module tic_msd_lane
  import tic_pkg::*;
#(
    localparam int unsigned LEFT_SHIFT_W  = 4,
    localparam int unsigned RIGHT_SHIFT_W = 3,
    localparam int unsigned ROUND_W       = 4,
    localparam int unsigned SHIFTS        = BETA_K_MAX - BETA_K_MIN + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input sample_t z_i,  // slot n in the cycle before edge n + 45
    input sample_t [LAGS-1:0] partner_i,  // z of lane c - L, same cycle
    output sample_t z_o,  // z_i one cycle later
    output sample_t late_z_o,  // z_i two cycles later, with power_o
    output logic [POWER_SQ_W-1:0] power_o,
    // Term stage, static over a window
    input logic recursive_i,
    input logic [LEFT_SHIFT_W-1:0] left_i,  // 16 - k, or 0 when k > 16
    input logic [RIGHT_SHIFT_W-1:0] right_i,  // k - 16, or 0 when k <= 16
    input logic [ROUND_W-1:0] round_i,  // 2^(k - 17), or 0 when k <= 16
    // Accumulator stage, slot n in the cycle before edge n + 48
    input logic [LAGS-1:0][SHIFTS-1:0] select_i,  // per lag, static over a window
    // One input per lag, so that no single net inside the lane drives all its accumulators
    input logic [LAGS-1:0] add_i,
    input logic [LAGS-1:0] clear_i,
    input logic [LAGS-1:0] commit_i,
    input logic [LAGS-1:0] restore_i,
    output acc_t [LAGS-1:0] held_o,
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
  sample_t                                  z_q;
  sample_t                                  late_z_q;
  logic     [POWER_SQ_W-1:0]                power_q;
  diff_sq_t [      LAGS-1:0]                diff_sq_q;
  shaped_t  [      LAGS-1:0]                term_q;
  logic     [      LAGS-1:0][ROUNDED_W-1:0] rounded;

  // DIFFERENCE
  always_ff @(posedge clk_i) begin
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      diff_q[lag] <= DIFF_W'(z_i) - DIFF_W'(partner_i[lag]);
    end
    z_q <= z_i;
  end

  // SQUARE
  // The difference of two 16-bit samples is at most 2^16 - 1 in magnitude, so its square fits in
  // DIFF_SQ_W bits.
  always_ff @(posedge clk_i) begin
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      diff_sq_q[lag] <= DIFF_SQ_W'(diff_q[lag] * diff_q[lag]);
    end
    power_q  <= POWER_SQ_W'(z_q * z_q);
    late_z_q <= z_q;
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
  for (genvar lag = 0; lag < LAGS; lag++) begin : gen_lag
    tic_msd_acc #(
        .SIGNED(1'b0)
    ) u_acc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .select_i   (select_i[lag]),
        .term_i     (ACC_W'(term_q[lag])),
        .add_i      (add_i[lag]),
        .clear_i    (clear_i[lag]),
        .commit_i   (commit_i[lag]),
        .restore_i  (restore_i[lag]),
        .held_o     (held_o[lag]),
        .committed_o(committed_o[lag])
    );
  end

  assign z_o      = z_q;
  assign late_z_o = late_z_q;
  assign power_o  = power_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LAGS-1:0] term_fits;

  always_comb begin
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      term_fits[lag] = ((rounded[lag] >> right_i) >> (SHAPED_W - 32'(left_i))) == '0;
    end
  end

  `TIC_MSD_LANE_ASSERT(a_shift_form, left_i == '0 || (right_i == '0 && round_i == '0))
  `TIC_MSD_LANE_ASSERT(a_term_fits, !recursive_i || term_fits == '1)
  `TIC_MSD_LANE_ASSERT(a_power_aligned, power_o == POWER_SQ_W'(late_z_o * late_z_o))

  `undef TIC_MSD_LANE_ASSERT
`endif

endmodule
