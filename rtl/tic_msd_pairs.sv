// Partner samples of the lag-L pairs that end on each channel of one slot.
module tic_msd_pairs
  import tic_pkg::*;
#(
    parameter int unsigned PAIR_LAGS = LAGS  // lags 1 to PAIR_LAGS
) (
    input  sample_t [LANES-1:0]                z_i,       // slot n
    input  sample_t [LANES-1:0]                prev_i,    // slot n - 1
    input  mode_e                              mode_i,    // of slot n
    output sample_t [LANES-1:0][PAIR_LAGS-1:0] partner_o
);

  logic unused_prev;
  assign unused_prev = ^prev_i;  // only the wrap lanes are read

  // Lane c - L of the same slot, or for a wrap pair lane c - L + K of the previous slot. K follows
  // the mode of slot n.
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    for (genvar lag = 0; lag < PAIR_LAGS; lag++) begin : gen_lag
      localparam int unsigned DISTANCE = lag + 1;

      if (lane % HALF_LANES >= DISTANCE) begin : gen_inside
        assign partner_o[lane][lag] = z_i[lane-DISTANCE];
      end else if (lane < HALF_LANES) begin : gen_wrap_low
        assign partner_o[lane][lag] = mode_i == MODE_SINGLE ?
            prev_i[lane+LANES-DISTANCE] : prev_i[lane+HALF_LANES-DISTANCE];
      end else begin : gen_wrap_high
        assign partner_o[lane][lag] = mode_i == MODE_SINGLE ?
            z_i[lane-DISTANCE] : prev_i[lane+HALF_LANES-DISTANCE];
      end
    end
  end

endmodule
