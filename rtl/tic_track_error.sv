// Tracker error stream from the normalized MSD deviations to the division for y(m).
module tic_track_error
  import tic_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input acc_t [LANES-1:0][LAGS-1:0] msd_i,
    input acc_t [LANES-1:0] power_i,
    input logic dual_i,
    input track_coef_t [WEIGHTS-1:0] weight_i,
    input logic [GROUPS-1:0][LAGS-1:0][DIV_QUO_W-1:0] kappa_i,  // kL per group
    input logic [GROUPS-1:0][5:0] shift_i,  // sh1 per group
    input logic [GROUPS-1:0][DIV_DEN_W-1:0] den_i,  // SC_1 >> sh1 per group
    // D_L of slot_lane_i, and e of slot_target_i once its window is complete
    input logic slot_valid_i,
    input logic slot_group_i,
    input lane_idx_t slot_lane_i,
    input logic slot_emit_i,
    input lane_idx_t slot_target_i,
    // Numerator abs(e) K 2^20, saturating, over SC_1 >> sh1
    output logic op_valid_o,
    output lane_idx_t op_lane_o,
    output logic op_negative_o,
    output logic [DIV_NUM_W-1:0] op_num_o,
    output logic [DIV_DEN_W-1:0] op_den_o
);

  localparam int unsigned KAPPA_FRAC = 18;  // kL carries kappa x 2^18
  localparam int unsigned PAIR_W = ACC_W + 1;  // P(c) + P(c - L)
  localparam int unsigned CHUNK_W = KAPPA_FRAC;  // power chunks of the kappa product
  localparam int unsigned CHUNKS = (ACC_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned CHUNK_SUM_W = CHUNK_W + 1;
  localparam int unsigned PART_W = DIV_QUO_W + CHUNK_SUM_W;
  localparam int unsigned SCALED_W = DIV_QUO_W + PAIR_W - KAPPA_FRAC;  // (kL pair) >> 18
  localparam int unsigned LOWER_W = PART_W + 1;  // two lower chunks of the product, >> 18
  localparam int unsigned DEV_W = SCALED_W + 1;  // D_L
  localparam int unsigned DELTA_W = DEV_W + 1;
  localparam int unsigned SLICE_W = 20;  // delta slices of the weight products
  localparam int unsigned SLICES = 3;
  localparam int unsigned PIECE_W = SLICE_W / 2;  // each slice multiplied in two pieces
  localparam int unsigned TERMS = 2 * WEIGHTS;  // products of one slice
  localparam int unsigned SLICE_SUM_W = TRACK_COEF_W + SLICE_W + 4;
  localparam int unsigned FULL_W = TRACK_COEF_W + DELTA_W + 3;  // sum of six weighted deltas
  localparam int unsigned WEIGHT_FRAC = 12;
  localparam int unsigned ERROR_W = FULL_W - WEIGHT_FRAC;  // e(m)
  localparam int unsigned WINDOW = 6;  // D_L(m - 1) to D_L(m + 4)
  localparam int unsigned Y_FRAC = 20;
  localparam int unsigned Y_SAT_SHIFT = 5;  // y saturates when a K >= den 2^5

  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [CHUNK_SUM_W-1:0] chunk_sum_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [SCALED_W-1:0] scaled_t;
  typedef logic [LOWER_W-1:0] lower_t;
  typedef logic [DIV_QUO_W-1:0] kappa_t;
  typedef logic signed [DEV_W-1:0] dev_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [TRACK_COEF_W+PIECE_W:0] piece_product_t;
  typedef logic signed [PIECE_W:0] piece_t;
  typedef logic signed [SLICE_SUM_W-1:0] slice_sum_t;
  typedef slice_sum_t [1:0] carry_save_t;  // sum and carry words
  typedef logic signed [FULL_W-1:0] full_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic [ERROR_W-1:0] magnitude_t;

  // Stage side band
  typedef struct packed {
    logic      group;
    logic      emit;
    lane_idx_t target;
  } slot_t;

  typedef struct packed {
    logic      group;
    lane_idx_t target;
  } channel_t;

  // DEVIATION STAGES
  logic                                       fetch_valid_q;
  slot_t                                      fetch_slot_q;
  acc_t           [     LAGS-1:0]             fetch_msd_q;
  acc_t                                       fetch_power_q;
  acc_t           [     LAGS-1:0]             earlier_power_q;  // P(c - 1) to P(c - 3)
  logic                                       pair_valid_q;
  slot_t                                      pair_slot_q;
  acc_t           [     LAGS-1:0]             pair_msd_q;
  chunk_sum_t     [     LAGS-1:0][CHUNKS-1:0] pair_q;  // chunks of P(c) and P(c - L) added apart
  kappa_t         [     LAGS-1:0]             pair_kappa_q;  // kL of the slot's group
  logic                                       part_valid_q;
  slot_t                                      part_slot_q;
  acc_t           [     LAGS-1:0]             part_msd_q;
  part_t          [     LAGS-1:0][CHUNKS-1:0] part_q;
  logic                                       lower_valid_q;
  slot_t                                      lower_slot_q;
  acc_t           [     LAGS-1:0]             lower_msd_q;
  lower_t         [     LAGS-1:0]             lower_q;
  part_t          [     LAGS-1:0]             upper_q;  // top chunk of the product
  logic                                       scaled_valid_q;
  slot_t                                      scaled_slot_q;
  acc_t           [     LAGS-1:0]             scaled_msd_q;
  scaled_t        [     LAGS-1:0]             scaled_q;
  logic                                       window_valid_q;
  slot_t                                      window_slot_q;
  dev_t           [     LAGS-1:0][WINDOW-1:0] window_q;  // newest first

  // ERROR STAGES
  logic                                       delta_valid_q;
  channel_t                                   delta_slot_q;
  delta_t         [  WEIGHTS-1:0]             delta_q;
  logic                                       slice_valid_q;
  channel_t                                   slice_slot_q;
  piece_product_t [   SLICES-1:0][ TERMS-1:0] slice_q;  // low pieces, then high pieces
  logic                                       compress_valid_q;
  channel_t                                   compress_slot_q;
  carry_save_t    [   SLICES-1:0]             compress_q;  // the twelve products of each slice
  logic                                       sum_valid_q;
  channel_t                                   sum_slot_q;
  slice_sum_t     [   SLICES-1:0]             sum_q;
  logic                                       error_valid_q;
  channel_t                                   error_slot_q;
  error_t                                     error_q;
  logic                                       magnitude_valid_q;
  channel_t                                   magnitude_slot_q;
  logic                                       magnitude_negative_q;
  magnitude_t                                 magnitude_q;
  logic                                       scaled_e_valid_q;
  channel_t                                   scaled_e_slot_q;
  logic                                       scaled_e_negative_q;
  magnitude_t                                 scaled_e_q;
  logic                                       op_valid_q;
  lane_idx_t                                  op_lane_q;
  logic                                       op_negative_q;
  logic           [DIV_NUM_W-1:0]             op_num_q;
  logic           [DIV_DEN_W-1:0]             op_den_q;

  // VALID CHAIN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q     <= 1'b0;
      pair_valid_q      <= 1'b0;
      part_valid_q      <= 1'b0;
      lower_valid_q     <= 1'b0;
      scaled_valid_q    <= 1'b0;
      window_valid_q    <= 1'b0;
      delta_valid_q     <= 1'b0;
      slice_valid_q     <= 1'b0;
      compress_valid_q  <= 1'b0;
      sum_valid_q       <= 1'b0;
      error_valid_q     <= 1'b0;
      magnitude_valid_q <= 1'b0;
      scaled_e_valid_q  <= 1'b0;
      op_valid_q        <= 1'b0;
    end else begin
      fetch_valid_q     <= slot_valid_i;
      pair_valid_q      <= fetch_valid_q;
      part_valid_q      <= pair_valid_q;
      lower_valid_q     <= part_valid_q;
      scaled_valid_q    <= lower_valid_q;
      window_valid_q    <= scaled_valid_q;
      delta_valid_q     <= window_valid_q && window_slot_q.emit;
      slice_valid_q     <= delta_valid_q;
      compress_valid_q  <= slice_valid_q;
      sum_valid_q       <= compress_valid_q;
      error_valid_q     <= sum_valid_q;
      magnitude_valid_q <= error_valid_q;
      scaled_e_valid_q  <= magnitude_valid_q;
      op_valid_q        <= scaled_e_valid_q;
    end
  end

  // FETCH
  always_ff @(posedge clk_i) begin
    fetch_slot_q  <= '{group: slot_group_i, emit: slot_emit_i, target: slot_target_i};
    fetch_msd_q   <= msd_i[slot_lane_i];
    fetch_power_q <= power_i[slot_lane_i];
  end

  // POWER PAIRS
  // The stream visits the channels of a group in ring order, so the powers of the three slots before
  // are P(c - 1), P(c - 2) and P(c - 3). The first slots of each group only fill this line.
  // The pair is kept as chunk sums without the carries between them, which the kappa products take
  // in their own weights, so no 49-bit carry chain is needed ahead of the multipliers.
  function automatic chunk_t power_chunk(acc_t power, int unsigned chunk);
    return chunk_t'(power >> (chunk * CHUNK_W));
  endfunction

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      earlier_power_q <= {earlier_power_q[LAGS-2:0], fetch_power_q};
    end
    pair_slot_q  <= fetch_slot_q;
    pair_msd_q   <= fetch_msd_q;
    pair_kappa_q <= kappa_i[fetch_slot_q.group];
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
        pair_q[lag][chunk] <= chunk_sum_t'(power_chunk(fetch_power_q, chunk)) +
            chunk_sum_t'(power_chunk(earlier_power_q[lag], chunk));
      end
    end
  end

  // KAPPA PRODUCTS
  // kL (P(c) + P(c - L)) is taken as three 26 x 19 products of the chunk sums and summed over two
  // stages. The chunks are as wide as the shift that follows, so only the lowest product reaches below
  // it and its low bits drop exactly.
  always_ff @(posedge clk_i) begin
    part_slot_q <= pair_slot_q;
    part_msd_q  <= pair_msd_q;
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
        part_q[lag][chunk] <= part_t'(pair_kappa_q[lag]) * part_t'(pair_q[lag][chunk]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lower_slot_q <= part_slot_q;
    lower_msd_q  <= part_msd_q;
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      lower_q[lag] <= lower_t'(part_q[lag][0][PART_W-1:KAPPA_FRAC]) + lower_t'(part_q[lag][1]);
      upper_q[lag] <= part_q[lag][2];
    end
  end

  always_ff @(posedge clk_i) begin
    scaled_slot_q <= lower_slot_q;
    scaled_msd_q  <= lower_msd_q;
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      scaled_q[lag] <= scaled_t'(lower_q[lag]) + (scaled_t'(upper_q[lag]) << CHUNK_W);
    end
  end

  // DEVIATION WINDOW
  always_ff @(posedge clk_i) begin
    window_slot_q <= scaled_slot_q;
    if (scaled_valid_q) begin
      for (int unsigned lag = 0; lag < LAGS; lag++) begin
        window_q[lag] <= {
          window_q[lag][WINDOW-2:0], dev_t'(scaled_msd_q[lag]) - dev_t'({1'b0, scaled_q[lag]})
        };
      end
    end
  end

  // IMBALANCE
  // With D_L(m + 4) newest, D_L(m - j) sits at 4 + j and D_L(m + L + j) at 4 - L - j.
  always_ff @(posedge clk_i) begin
    delta_slot_q <= '{group: window_slot_q.group, target: window_slot_q.target};
    for (int unsigned lag = 0; lag < LAGS; lag++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        delta_q[2*lag+j] <= delta_t'(window_q[lag][4+j]) - delta_t'(window_q[lag][3-lag-j]);
      end
    end
  end

  // WEIGHT PRODUCTS
  // Every slice of a delta is multiplied in two pieces of 10 bits, so that each product is a 16 x 11
  // multiply. Only the top piece of the top slice is signed.
  function automatic piece_t delta_piece(delta_t delta, int unsigned s, int unsigned piece);
    int unsigned low = s * SLICE_W + piece * PIECE_W;
    return (s == SLICES - 1 && piece == 1) ? piece_t'(delta >>> low) : {1'b0, PIECE_W'(delta >> low)};
  endfunction

  always_ff @(posedge clk_i) begin
    slice_slot_q <= delta_slot_q;
    for (int unsigned s = 0; s < SLICES; s++) begin
      for (int unsigned piece = 0; piece < 2; piece++) begin
        for (int unsigned i = 0; i < WEIGHTS; i++) begin
          slice_q[s][piece*WEIGHTS+i] <= piece_product_t'(weight_i[i]) *
              piece_product_t'(delta_piece(delta_q[i], s, piece));
        end
      end
    end
  end

  // WEIGHTED SUM
  // The twelve products of a slice are reduced to a sum and a carry word by five levels of full adders
  // without carry propagation, and the one carry-propagate add follows in the next stage. Both words
  // wrap at the slice sum width, which holds the exact sum.
  function automatic carry_save_t compress(slice_sum_t first, slice_sum_t second,
                                           slice_sum_t third);
    carry_save_t words;
    words[0] = first ^ second ^ third;
    words[1] = ((first & second) | (first & third) | (second & third)) << 1;
    return words;
  endfunction

  always_ff @(posedge clk_i) begin
    compress_slot_q <= slice_slot_q;
    for (int unsigned s = 0; s < SLICES; s++) begin
      slice_sum_t [TERMS-1:0] term;
      carry_save_t [3:0] first;
      carry_save_t [1:0] second;
      carry_save_t [1:0] third;
      carry_save_t fourth;
      for (int unsigned i = 0; i < WEIGHTS; i++) begin
        term[i]         = slice_sum_t'(slice_q[s][i]);
        term[WEIGHTS+i] = slice_sum_t'(slice_q[s][WEIGHTS+i]) <<< PIECE_W;
      end
      for (int unsigned k = 0; k < 4; k++) begin
        first[k] = compress(term[3*k], term[3*k+1], term[3*k+2]);
      end
      second[0] = compress(first[0][0], first[0][1], first[1][0]);
      second[1] = compress(first[1][1], first[2][0], first[2][1]);
      third[0]  = compress(second[0][0], second[0][1], second[1][0]);
      third[1]  = compress(second[1][1], first[3][0], first[3][1]);
      fourth    = compress(third[0][0], third[0][1], third[1][0]);
      compress_q[s] <= compress(fourth[0], fourth[1], third[1][1]);
    end
  end

  always_ff @(posedge clk_i) begin
    sum_slot_q <= compress_slot_q;
    for (int unsigned s = 0; s < SLICES; s++) begin
      sum_q[s] <= compress_q[s][0] + compress_q[s][1];
    end
  end

  full_t full;
  assign full = full_t'(sum_q[0]) + (full_t'(sum_q[1]) <<< SLICE_W) +
      (full_t'(sum_q[2]) <<< (2 * SLICE_W));

  always_ff @(posedge clk_i) begin
    error_slot_q <= sum_slot_q;
    error_q      <= error_t'(full >>> WEIGHT_FRAC);
  end

  // NORMALIZATION
  // y(m) saturates when a K >= den 2^5. Otherwise a K 2^20 < den 2^25 fits the divider, and a
  // saturating numerator stands for the saturated case.
  error_t error_inverted;
  logic [DIV_NUM_W+DIV_DEN_W-1:0] limit;
  logic [5:0] kappa_shift;

  assign error_inverted = ~error_q;

  always_ff @(posedge clk_i) begin
    magnitude_slot_q <= error_slot_q;
    magnitude_negative_q <= error_q[ERROR_W-1];
    magnitude_q          <= error_q[ERROR_W-1] ? magnitude_t'(error_inverted) + magnitude_t'(1) :
        magnitude_t'(error_q);
  end

  always_ff @(posedge clk_i) begin
    scaled_e_slot_q     <= magnitude_slot_q;
    scaled_e_negative_q <= magnitude_negative_q;
    scaled_e_q          <= magnitude_q >> shift_i[magnitude_slot_q.group];
  end

  assign kappa_shift = dual_i ? 6'(LANE_W - 1) : 6'(LANE_W);
  assign limit = (DIV_NUM_W + DIV_DEN_W)'(den_i[scaled_e_slot_q.group]) << (6'(Y_SAT_SHIFT) -
                                                                             kappa_shift);

  always_ff @(posedge clk_i) begin
    op_lane_q <= scaled_e_slot_q.target;
    op_negative_q <= scaled_e_negative_q;
    op_den_q <= den_i[scaled_e_slot_q.group];
    op_num_q      <= (DIV_NUM_W + DIV_DEN_W)'(scaled_e_q) >= limit ? '1 :
        DIV_NUM_W'(scaled_e_q) << (kappa_shift + 6'(Y_FRAC));
  end

  assign op_valid_o    = op_valid_q;
  assign op_lane_o     = op_lane_q;
  assign op_negative_o = op_negative_q;
  assign op_num_o      = op_num_q;
  assign op_den_o      = op_den_q;

  if (CHUNKS != 3) begin : gen_chunks_unexpected
    $error("tic_track_error: the kappa product sum expects three chunks");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_TRACK_ERROR_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `TIC_TRACK_ERROR_ASSERT(a_slot_known, !$isunknown(slot_valid_i))
  `TIC_TRACK_ERROR_ASSERT(a_emit_has_slot, slot_emit_i |-> slot_valid_i)
  `TIC_TRACK_ERROR_ASSERT(a_group_in_mode, slot_valid_i && slot_group_i |-> dual_i)
  `TIC_TRACK_ERROR_ASSERT(a_magnitude_fits,
                          error_valid_q |-> error_q != {1'b1, {(ERROR_W - 1) {1'b0}}})

  `undef TIC_TRACK_ERROR_ASSERT
`endif

endmodule
