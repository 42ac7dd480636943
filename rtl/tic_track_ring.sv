// Tracker ring solve, ring filter and fine-skew update of the groups that the error stream serves.
module tic_track_ring
  import tic_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,  // capture the request
    input mode_e mode_i,
    input track_coef_t [FILTER_TAPS-1:0] filter_i,
    input logic [GROUPS-1:0][4:0] shift_i,  // s of each group
    input skew_t [LANES-1:0] skew_i,
    input logic [LANES-1:0][TRACK_FRAC-1:0] frac_i,
    input logic [GROUPS-1:0] late_i,  // y of the run is kept
    input logic [GROUPS-1:0] take_i,  // the kept y is used
    input logic begin_i,  // groups_i is known
    input logic [GROUPS-1:0] groups_i,  // groups to update
    input logic [GROUPS-1:0] measured_i,  // groups whose y arrives
    input logic y_valid_i,
    input lane_idx_t y_lane_i,
    input logic signed [DIV_QUO_W-1:0] y_i,
    output logic done_o,  // pulse, every y in, every group written
    output skew_t [LANES-1:0] skew_o,
    output logic [LANES-1:0][TRACK_FRAC-1:0] frac_o
);

  localparam int unsigned Y_W = DIV_QUO_W;  // y(m), signed
  localparam int unsigned SUM_W = 44;  // prefix sums and means of one group
  localparam int unsigned S1_W = Y_W + LANE_W + 2;  // S1(m), K terms of y' below 2^26
  localparam int unsigned RING_W = 40;  // S2(m) and r(m)
  localparam int unsigned PAIR_W = RING_W + 1;  // r(m - i) + r(m + i)
  localparam int unsigned LOW_W = 21;  // pair bits below the high half of the filter products
  localparam int unsigned PRODUCT_W = TRACK_COEF_W + LOW_W + 1;
  localparam int unsigned HALF_SUM_W = PRODUCT_W + 2;
  localparam int unsigned FILTER_W = HALF_SUM_W + LOW_W;
  localparam int unsigned COEF_FRAC = 12;
  localparam int unsigned V_W = FILTER_W - COEF_FRAC;  // v(m)
  localparam int unsigned POSITION_W = SKEW_W + TRACK_FRAC;  // X = d 256 + frac
  localparam int unsigned LEAK_W = POSITION_W + LANE_W;
  localparam int unsigned CHANGE_W = V_W + TRACK_FRAC + 1;  // dx
  localparam int unsigned NEXT_W = CHANGE_W + 1;  // X + dx
  localparam int unsigned T3_W = 13;  // K (K + 1) (K + 2) / 6
  localparam int unsigned TAPS = 5;
  localparam int unsigned PRIME_STEPS = 6;
  localparam lane_idx_t MASK_SINGLE = lane_idx_t'(LANES - 1);
  localparam lane_idx_t MASK_DUAL = lane_idx_t'(HALF_LANES - 1);
  localparam logic signed [NEXT_W-1:0] POSITION_MAX = NEXT_W'(SKEW_MAX) <<< TRACK_FRAC;
  localparam logic signed [NEXT_W-1:0] POSITION_MIN = NEXT_W'(SKEW_MIN) <<< TRACK_FRAC;

  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [S1_W-1:0] s1_t;
  typedef logic signed [RING_W-1:0] ring_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [HALF_SUM_W-1:0] half_sum_t;
  typedef logic signed [FILTER_W-1:0] filter_t;
  typedef logic signed [V_W-1:0] v_t;
  typedef logic signed [POSITION_W-1:0] position_t;
  typedef logic signed [LEAK_W-1:0] leak_t;
  typedef logic signed [CHANGE_W-1:0] change_t;
  typedef logic signed [NEXT_W-1:0] next_t;
  typedef logic [LANE_W:0] item_t;  // stream item, 0 to K + 3

  typedef enum logic [2:0] {
    RING_IDLE   = 3'd0,
    RING_WAIT   = 3'd1,  // prefix sums of the next group
    RING_PRIME  = 3'd2,  // means and the last three S2 values
    RING_STREAM = 3'd3,  // S2 and r in ring order into the filter
    RING_DRAIN  = 3'd4,  // last updates of the last group
    RING_DONE   = 3'd5
  } ring_state_e;

  // Request
  logic dual_q;
  mode_e run_mode;
  logic group1_q;  // group 1 is updated too
  track_coef_t [FILTER_TAPS-1:0] filter_q;
  logic [GROUPS-1:0][4:0] shift_q;
  skew_t [LANES-1:0] skew_q;
  logic [LANES-1:0][TRACK_FRAC-1:0] frac_q;
  lane_idx_t mask;

  // Common-mode leakage
  lane_idx_t leak_lane_q;
  logic leak_run_q;
  leak_t [GROUPS-1:0] leak_sum_q;

  // y store
  y_t [LANES-1:0] y_q;  // y of the update
  y_t [LANES-1:0] kept_q;  // y of a late run, for the next run
  logic [LANES-1:0] arrived_q;
  logic [GROUPS-1:0] late_q;
  logic [GROUPS-1:0] take_q;
  logic [LANES-1:0] expected_q;  // lanes of the measured groups
  logic y_late;
  logic copy_q;  // the cycle after start

  // Prefix sums
  logic sum_run_q;
  logic sum_group_q;
  lane_idx_t sum_index_q;
  lane_idx_t sum_lane;
  logic consume;
  logic sum_last_group;
  sum_t first_q;  // prefix sum of y
  sum_t second_q;  // prefix sum of the first
  sum_t third_q;  // prefix sum of the second
  logic [2:1] chain_valid_q;
  logic [2:1] chain_first_q;
  logic [2:1] chain_last_q;
  logic [2:1] chain_group_q;
  logic third_valid_q;
  logic third_last_q;
  logic third_group_q;
  sum_t [GROUPS-1:0] total1_q;
  sum_t [GROUPS-1:0] total2_q;
  sum_t [GROUPS-1:0] total3_q;
  logic [GROUPS-1:0] summed_q;

  // Means and priming
  ring_state_e state_q;
  logic group_q;
  logic [2:0] prime_step_q;
  sum_t mean_y_q;
  sum_t mean_s1_q;
  ring_t mean_s2_q;
  sum_t sum_s1_q;
  sum_t sum_s2_q;
  sum_t cubic_q;  // mean y K (K + 1) (K + 2) / 6
  sum_t partial_q;
  sum_t last_s1_q;  // S1(K - 1), then S1'(K - 1), then S1'(K - 2)
  sum_t last_y_q;  // y'(K - 1)
  sum_t prime_s2_q[3];  // S2(K - 1), S2(K - 2), S2(K - 3)

  // Stream
  item_t item_q;
  logic [2:1] forward_valid_q;
  s1_t forward_y_q;  // y'(m)
  s1_t forward_s1_q;
  sum_t forward_s2_q;
  logic [2:1] forward_first_q;
  ring_t first_s2_q;  // S2(0), item K + 3
  ring_t item_s2;
  logic r_valid_q;
  item_t r_item_q;
  ring_t r_q;
  ring_t [TAPS-1:0] taps_q;  // r(m + 2) newest
  item_t taps_item_q;
  logic r_group_q;
  logic taps_group_q;
  logic taps_valid_q;

  // Filter and update
  logic pair_valid_q;
  lane_idx_t pair_lane_q;
  pair_t [FILTER_TAPS-1:0] pair_q;
  logic product_valid_q;
  lane_idx_t product_lane_q;
  product_t [FILTER_TAPS-1:0][1:0] product_q;  // low and high halves
  logic half_valid_q;
  lane_idx_t half_lane_q;
  half_sum_t [1:0] half_q;
  logic v_valid_q;
  lane_idx_t v_lane_q;
  v_t v_q;
  logic shifted_valid_q;
  lane_idx_t shifted_lane_q;
  change_t shifted_q;
  logic change_valid_q;
  lane_idx_t change_lane_q;
  change_t change_q;
  logic next_valid_q;
  lane_idx_t next_lane_q;
  next_t next_q;
  logic [LANE_W:0] updates_left_q;
  logic done_q;

  skew_t [LANES-1:0] new_skew_q;
  logic [LANES-1:0][TRACK_FRAC-1:0] new_frac_q;

  // GROUP GEOMETRY
  function automatic position_t position_of(skew_t skew, logic [TRACK_FRAC-1:0] frac);
    return {skew, frac};
  endfunction

  // K (K + 1) / 2 = 2^(2 kappa - 1) + 2^(kappa - 1)
  function automatic sum_t triangle(sum_t value, logic [2:0] log2_ways);
    return (value <<< (2 * log2_ways - 1)) + (value <<< (log2_ways - 1));
  endfunction

  function automatic logic [T3_W-1:0] cubic_of(logic [2:0] log2_ways);
    logic [T3_W-1:0] cubic;
    unique case (log2_ways)
      3'd2: cubic = T3_W'(20);
      3'd3: cubic = T3_W'(120);
      3'd4: cubic = T3_W'(816);
      default: cubic = T3_W'(5984);
    endcase
    return cubic;
  endfunction

  logic [2:0] kappa;
  assign run_mode = dual_q ? MODE_DUAL : MODE_SINGLE;
  assign kappa = dual_q ? 3'(LANE_W - 1) : 3'(LANE_W);
  assign mask = dual_q ? MASK_DUAL : MASK_SINGLE;

  // REQUEST CAPTURE
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dual_q   <= mode_i == MODE_DUAL;
      filter_q <= filter_i;
      shift_q  <= shift_i;
      skew_q   <= skew_i;
      frac_q   <= frac_i;
    end
    if (begin_i) begin
      group1_q <= groups_i[1];
    end
  end

  // LEAKAGE
  // The group sums of X are taken one lane per cycle while the error stream runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_run_q  <= 1'b0;
      leak_lane_q <= '0;
    end else if (start_i) begin
      leak_run_q  <= 1'b1;
      leak_lane_q <= '0;
    end else if (leak_run_q) begin
      leak_lane_q <= leak_lane_q + 1'b1;
      leak_run_q  <= leak_lane_q != lane_idx_t'(LANES - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      leak_sum_q <= '0;
    end else if (leak_run_q) begin
      leak_sum_q[lane_group(run_mode, int'(leak_lane_q))] <=
          leak_sum_q[lane_group(run_mode, int'(leak_lane_q))] +
          leak_t'(position_of(skew_q[leak_lane_q], frac_q[leak_lane_q]));
    end
  end

  // Y STORE
  // A late run keeps its y for the next run, which copies it in after its start, so the update
  // below reads one store whichever window it takes. The copy waits a cycle for the registered
  // request, because the take flags come from the gain schedule at the read point.
  assign y_late = late_q[lane_group(run_mode, int'(y_lane_i))];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q  <= '0;
      late_q     <= '0;
      take_q     <= '0;
      expected_q <= '0;
      copy_q     <= 1'b0;
    end else if (start_i) begin
      arrived_q <= '0;
      late_q    <= late_i;
      take_q    <= take_i;
      copy_q    <= 1'b1;
    end else begin
      copy_q <= 1'b0;
      if (y_valid_i) begin
        arrived_q[y_lane_i] <= 1'b1;
      end
      if (begin_i) begin
        for (int unsigned l = 0; l < LANES; l++) begin
          expected_q[l] <= measured_i[lane_group(run_mode, l)];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (copy_q && take_q[lane_group(run_mode, l)]) begin
        y_q[l] <= kept_q[l];
      end else if (y_valid_i && !y_late && y_lane_i == lane_idx_t'(l)) begin
        y_q[l] <= y_i;
      end
    end
    if (y_valid_i && y_late) begin
      kept_q[y_lane_i] <= y_i;
    end
  end

  // PREFIX SUMS
  // Channels are taken in ring order as their y arrives. The three chained sums give the sums of
  // S1 and S2 in closed form, so the means are known before the stream starts.
  assign sum_lane       = group_lane(dual_q, sum_group_q, sum_index_q);
  assign consume        = sum_run_q && (take_q[sum_group_q] || arrived_q[sum_lane]);
  assign sum_last_group = !dual_q || sum_group_q || !group1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_run_q     <= 1'b0;
      sum_group_q   <= 1'b0;
      sum_index_q   <= '0;
      chain_valid_q <= '0;
      third_valid_q <= 1'b0;
      summed_q      <= '0;
    end else if (start_i) begin
      sum_run_q     <= 1'b0;
      chain_valid_q <= '0;
      third_valid_q <= 1'b0;
      summed_q      <= '0;
    end else begin
      chain_valid_q <= {chain_valid_q[1], consume};
      third_valid_q <= chain_valid_q[2];
      if (begin_i) begin
        sum_run_q   <= groups_i != '0;
        sum_group_q <= dual_q && !groups_i[0];
        sum_index_q <= '0;
      end else if (consume) begin
        if (sum_index_q != mask) begin
          sum_index_q <= sum_index_q + 1'b1;
        end else begin
          sum_index_q <= '0;
          sum_group_q <= 1'b1;
          sum_run_q   <= !sum_last_group;
        end
      end
      if (third_valid_q && third_last_q) begin
        summed_q[third_group_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    chain_first_q <= {chain_first_q[1], sum_index_q == '0};
    chain_last_q  <= {chain_last_q[1], sum_index_q == mask};
    chain_group_q <= {chain_group_q[1], sum_group_q};
    third_last_q  <= chain_last_q[2];
    third_group_q <= chain_group_q[2];
    if (consume) begin
      first_q <= (sum_index_q == '0 ? '0 : first_q) + sum_t'(y_q[sum_lane]);
    end
    if (chain_valid_q[1]) begin
      second_q <= (chain_first_q[1] ? '0 : second_q) + first_q;
      if (chain_last_q[1]) total1_q[chain_group_q[1]] <= first_q;
    end
    if (chain_valid_q[2]) begin
      third_q <= (chain_first_q[2] ? '0 : third_q) + second_q;
      if (chain_last_q[2]) total2_q[chain_group_q[2]] <= second_q;
    end
    if (third_valid_q && third_last_q) begin
      total3_q[third_group_q] <= third_q;
    end
  end

  // MEANS AND PRIMING
  // The stream starts with S2(K - 3), S2(K - 2) and S2(K - 1), found backwards from the sums, so
  // the filter sees its ring neighbours across the wrap without a second pass.
  logic group_ready;
  logic last_group;

  assign group_ready = summed_q[group_q];
  assign last_group  = !dual_q || group_q || !group1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= RING_IDLE;
      group_q      <= 1'b0;
      prime_step_q <= '0;
      item_q       <= '0;
      done_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        state_q <= RING_IDLE;
      end else begin
        unique case (state_q)
          RING_IDLE: begin
            if (begin_i) begin
              state_q <= groups_i != '0 ? RING_WAIT : RING_DONE;
              group_q <= dual_q && !groups_i[0];
            end
          end
          RING_WAIT: begin
            if (group_ready) begin
              state_q      <= RING_PRIME;
              prime_step_q <= '0;
            end
          end
          RING_PRIME: begin
            prime_step_q <= prime_step_q + 1'b1;
            if (prime_step_q == 3'(PRIME_STEPS - 1)) begin
              state_q <= RING_STREAM;
              item_q  <= '0;
            end
          end
          // The next group is primed while the filter still works on this one, so everything past
          // the r stream takes its group from the lane.
          RING_STREAM: begin
            item_q <= item_q + 1'b1;
            if (item_q == item_t'(mask) + item_t'(4)) begin
              state_q <= last_group ? RING_DRAIN : RING_WAIT;
              group_q <= 1'b1;
            end
          end
          RING_DRAIN: begin
            if (updates_left_q == '0) begin
              state_q <= RING_DONE;
            end
          end
          // A late group that is not updated still hands in its y before the done pulse.
          RING_DONE: begin
            if ((arrived_q & expected_q) == expected_q) begin
              state_q <= RING_IDLE;
              done_q  <= 1'b1;
            end
          end
          // verilator coverage_off
          default: state_q <= RING_IDLE;  // every state has its arm
          // verilator coverage_on
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RING_PRIME) begin
      unique case (prime_step_q)
        3'd0: begin
          mean_y_q <= total1_q[group_q] >>> kappa;
        end
        3'd1: begin
          sum_s1_q  <= total2_q[group_q] - triangle(mean_y_q, kappa);
          cubic_q   <= sum_t'(y_t'(mean_y_q) * $signed({1'b0, cubic_of(kappa)}));
          last_s1_q <= total1_q[group_q] - (mean_y_q <<< kappa);
          last_y_q  <= sum_t'(y_q[group_lane(dual_q, group_q, mask)]) - mean_y_q;
        end
        3'd2: begin
          mean_s1_q <= sum_s1_q >>> kappa;
          partial_q <= total3_q[group_q] - cubic_q;
        end
        3'd3: begin
          sum_s2_q      <= partial_q - triangle(mean_s1_q, kappa);
          prime_s2_q[0] <= sum_s1_q - (mean_s1_q <<< kappa);
          last_s1_q     <= last_s1_q - mean_s1_q;
        end
        3'd4: begin
          mean_s2_q     <= ring_t'(sum_s2_q >>> kappa);
          prime_s2_q[1] <= prime_s2_q[0] - last_s1_q;
          last_s1_q     <= last_s1_q - last_y_q;
        end
        default: begin
          prime_s2_q[2] <= prime_s2_q[1] - last_s1_q;
        end
      endcase
    end
  end

  // STREAM
  // Item i carries S2(i - 3) and becomes r(i - 2) = -(S2(i - 3) - mean), indices modulo K.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q <= '0;
      r_valid_q       <= 1'b0;
    end else begin
      forward_valid_q <= {forward_valid_q[1], state_q == RING_STREAM && item_q <= item_t'(mask)};
      r_valid_q       <= state_q == RING_STREAM;
    end
  end

  always_ff @(posedge clk_i) begin
    forward_first_q <= {forward_first_q[1], item_q == '0};
    if (state_q == RING_STREAM && item_q <= item_t'(mask)) begin
      forward_y_q <= s1_t'(y_q[group_lane(dual_q, group_q, lane_idx_t'(item_q))]) - s1_t'(mean_y_q);
    end
    if (forward_valid_q[1]) begin
      forward_s1_q <= (forward_first_q[1] ? '0 : forward_s1_q) + forward_y_q;
    end
    if (forward_valid_q[2]) begin
      forward_s2_q <= (forward_first_q[2] ? '0 : forward_s2_q) + sum_t'(forward_s1_q) - mean_s1_q;
    end
    if (item_q == item_t'(3)) begin
      first_s2_q <= ring_t'(forward_s2_q);
    end
  end

  always_comb begin
    if (item_q < item_t'(3)) begin
      item_s2 = ring_t'(prime_s2_q[2-item_q]);
    end else if (item_q == item_t'(mask) + item_t'(4)) begin
      item_s2 = first_s2_q;
    end else begin
      item_s2 = ring_t'(forward_s2_q);
    end
  end

  always_ff @(posedge clk_i) begin
    r_item_q  <= item_q;
    r_group_q <= group_q;
    r_q       <= mean_s2_q - item_s2;
    if (r_valid_q) begin
      taps_q <= {taps_q[TAPS-2:0], r_q};
    end
    taps_item_q  <= r_item_q;
    taps_group_q <= r_group_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps_valid_q <= 1'b0;
    end else begin
      taps_valid_q <= r_valid_q && r_item_q >= item_t'(4);
    end
  end

  // RING FILTER
  // v(m) = (f0 r(m) + f1 (r(m - 1) + r(m + 1)) + f2 (r(m - 2) + r(m + 2))) >>> 12, with each pair split
  // into a low and a high half so that every product stays near 16 x 21 bits.
  always_ff @(posedge clk_i) begin
    pair_lane_q <= group_lane(dual_q, taps_group_q, lane_idx_t'(taps_item_q - item_t'(4)));
    pair_q[0]   <= pair_t'(taps_q[2]);
    pair_q[1]   <= pair_t'(taps_q[1]) + pair_t'(taps_q[3]);
    pair_q[2]   <= pair_t'(taps_q[0]) + pair_t'(taps_q[4]);
  end

  always_ff @(posedge clk_i) begin
    product_lane_q <= pair_lane_q;
    for (int unsigned i = 0; i < FILTER_TAPS; i++) begin
      product_q[i][0] <= product_t'(filter_q[i]) * product_t'({1'b0, pair_q[i][LOW_W-1:0]});
      product_q[i][1] <= product_t'(filter_q[i]) * product_t'($signed(pair_q[i][PAIR_W-1:LOW_W]));
    end
  end

  always_ff @(posedge clk_i) begin
    half_lane_q <= product_lane_q;
    for (int unsigned h = 0; h < 2; h++) begin
      half_q[h] <= half_sum_t'(product_q[0][h]) + half_sum_t'(product_q[1][h]) +
          half_sum_t'(product_q[2][h]);
    end
  end

  filter_t filtered;
  assign filtered = filter_t'(half_q[0]) + (filter_t'(half_q[1]) <<< LOW_W);

  always_ff @(posedge clk_i) begin
    v_lane_q <= half_lane_q;
    v_q      <= v_t'(filtered >>> COEF_FRAC);
  end

  // UPDATE
  position_t position;
  change_t   change;
  logic      hold;

  assign position = position_of(skew_q[change_lane_q], frac_q[change_lane_q]);
  assign hold = (skew_q[change_lane_q] == SKEW_MAX && change_q > 0) ||
      (skew_q[change_lane_q] == SKEW_MIN && change_q < 0);
  assign change = hold ? '0 : change_q;

  always_ff @(posedge clk_i) begin
    shifted_lane_q <= v_lane_q;
    shifted_q <= (change_t'(v_q) <<< TRACK_FRAC) >>> shift_q[lane_group(run_mode, int'(v_lane_q))];
    change_lane_q <= shifted_lane_q;
    change_q <= shifted_q - (change_t'(leak_sum_q[lane_group(
        run_mode, int'(shifted_lane_q)
    )]) >>> (4'(kappa) + 4'd4));
    next_lane_q <= change_lane_q;
    next_q <= next_t'(position) + next_t'(change);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q    <= 1'b0;
      product_valid_q <= 1'b0;
      half_valid_q    <= 1'b0;
      v_valid_q       <= 1'b0;
      shifted_valid_q <= 1'b0;
      change_valid_q  <= 1'b0;
      next_valid_q    <= 1'b0;
      updates_left_q  <= '0;
    end else begin
      pair_valid_q    <= taps_valid_q;
      product_valid_q <= pair_valid_q;
      half_valid_q    <= product_valid_q;
      v_valid_q       <= half_valid_q;
      shifted_valid_q <= v_valid_q;
      change_valid_q  <= shifted_valid_q;
      next_valid_q    <= change_valid_q;
      if (begin_i) begin
        updates_left_q <= (dual_q ? (LANE_W + 1)'(HALF_LANES) : (LANE_W + 1)'(LANES)) *
            ((LANE_W + 1)'(groups_i[0]) + (LANE_W + 1)'(groups_i[1]));
      end else if (next_valid_q) begin
        updates_left_q <= updates_left_q - 1'b1;
      end
    end
  end

  // CLAMP AND RESULT
  next_t clamped;
  assign clamped = next_q > POSITION_MAX ? POSITION_MAX : next_q < POSITION_MIN ? POSITION_MIN :
      next_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      new_skew_q <= skew_i;
      new_frac_q <= frac_i;
    end else if (next_valid_q) begin
      new_skew_q[next_lane_q] <= skew_t'(clamped >>> TRACK_FRAC);
      new_frac_q[next_lane_q] <= clamped[TRACK_FRAC-1:0];
    end
  end

  assign done_o = done_q;
  assign skew_o = new_skew_q;
  assign frac_o = new_frac_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_TRACK_RING_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `TIC_TRACK_RING_ASSERT(a_y_known, !$isunknown(y_valid_i))
  `TIC_TRACK_RING_ASSERT(a_y_once, y_valid_i |-> !arrived_q[y_lane_i])
  `TIC_TRACK_RING_ASSERT(a_y_expected, y_valid_i && state_q != RING_IDLE |-> expected_q[y_lane_i])
  `TIC_TRACK_RING_ASSERT(a_take_late, start_i |-> (take_i & ~late_i) == '0)
  `TIC_TRACK_RING_ASSERT(a_copy_before_begin, begin_i |-> !copy_q && !start_i)
  // A kept y is taken only when the last run was late on the group and every y of it arrived.
  for (genvar g = 0; g < GROUPS; g++) begin : gen_take_checks
    logic [LANES-1:0] group_lanes;
    for (genvar l = 0; l < LANES; l++) begin : gen_lanes
      assign group_lanes[l] = lane_group(run_mode, l) == 1'(g);
    end
    `TIC_TRACK_RING_ASSERT(
        a_take_complete,
        start_i && take_i[g] |-> late_q[g] && (group_lanes & ~(arrived_q & expected_q)) == '0)
  end
  `TIC_TRACK_RING_ASSERT(a_begin_when_idle, begin_i |-> state_q == RING_IDLE)
  // The forward recurrence closes the ring on the S2(K - 1) found backwards.
  `TIC_TRACK_RING_ASSERT(
      a_ring_closes,
      state_q == RING_STREAM && item_q == item_t'(mask) + item_t'(3) |-> ring_t'(forward_s2_q) == ring_t'(prime_s2_q[0]))
  // y' and S1 are kept narrow, which holds while the mean of y lies in the range of y.
  `TIC_TRACK_RING_ASSERT(
      a_mean_y_fits,
      state_q == RING_STREAM |-> mean_y_q >= -(sum_t'(1) <<< (Y_W - 1)) && mean_y_q < (sum_t'(1) <<< (Y_W - 1)))
  `TIC_TRACK_RING_ASSERT(
      a_r_fits, state_q == RING_STREAM |-> (mean_s2_q - item_s2) != {1'b1, {(RING_W - 1) {1'b0}}})

  `undef TIC_TRACK_RING_ASSERT
`endif

endmodule
