// Window qualification of each lane group from the ungated window sums.
module tic_qual
  import tic_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  window_t        window_i,
    input  window_sums_t   sums_i,
    output qual_decision_t decision_o,
    output qual_status_t   status_o
);

  // SCHEDULE
  // Step 0 is the cycle of window_i.done, and the decision registers load in DECIDE_STEP, so decide is
  // high in the cycle before edge E + CAL_DECIDE.
  localparam int unsigned DECIDE_STEP = CAL_DECIDE - CAL_SUMS - 2;
  localparam int unsigned SCHED_W = $clog2(DECIDE_STEP + 1);
  localparam int unsigned PAIRS = LANES / 2;  // channel pass, two channels per step
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned PASS_STAGES = 6;  // pair issue to group sums
  localparam int unsigned MAC_STAGES = 4;  // issue to result
  localparam int unsigned GROUP_VAR_STAGES = 2;  // result to G
  localparam int unsigned SPREAD_STAGES = 3;  // group sums to spread check
  localparam int unsigned TOTAL_READY = LANE_W + 1;  // adder tree and magnitude

  localparam int unsigned STEP_BW_LO0 = 1;
  localparam int unsigned STEP_BW_HI0 = 2;
  localparam int unsigned STEP_LAG0 = 3;
  localparam int unsigned STEP_BW_LO1 = 4;
  localparam int unsigned STEP_BW_HI1 = 5;
  localparam int unsigned STEP_SQUARE0 = 6;  // three steps per group
  localparam int unsigned STEP_SQUARE1 = STEP_SQUARE0 + 3;
  localparam int unsigned STEP_LAG1 = STEP_SQUARE1 + 3;
  localparam int unsigned STEP_VAR0 = STEP_SQUARE0 + 2 + MAC_STAGES + GROUP_VAR_STAGES;
  localparam int unsigned STEP_VAR1 = STEP_SQUARE1 + 2 + MAC_STAGES + GROUP_VAR_STAGES;
  // Group 0 of the dual mode leaves the spread multiplier here, once its last pair is summed.
  localparam int unsigned SPREAD_SWITCH = PAIRS / 2 + PASS_STAGES;

  // WIDTHS
  localparam int unsigned LIMB_W = 16;
  localparam int unsigned PRODUCT_W = 2 * LIMB_W;
  localparam int unsigned SQUARE_W = 2 * LANE_SUM_W - 1;  // S1(c)^2
  localparam int unsigned SCALED_SQ_W = LANE_SQ_SUM_W + WINDOW_LOG2_MAX;  // W S2(c)
  localparam int unsigned DIFF_W = SQUARE_W + 1;
  localparam int unsigned SV_W = VAR_W + LANE_W;
  localparam int unsigned TOTAL_W = LANE_SUM_W + LANE_W;  // sum of S1(c) over a group
  localparam int unsigned MAC_LIMBS = (WSUM_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned MAC_PART_W = WSUM_W + LIMB_W;
  localparam int unsigned MAC_ACC_W = MAC_PART_W + 2;
  localparam int unsigned SCALED_SP_W = WSUM_W + WINDOW_LOG2_MAX + LANE_W;  // K W SP
  localparam int unsigned GROUP_DIFF_W = SCALED_SP_W + 1;
  localparam int unsigned POWER_FLOOR_W = 32 + WINDOW_LOG2_MAX + LANE_W;
  localparam int unsigned VAR_CMP_W = SV_W + 17;
  localparam int unsigned SPREAD_PART_W = SV_W + LIMB_W;
  localparam int unsigned SPREAD_CMP_W = VAR_W + LANE_W + 18;
  localparam int unsigned SV_LIMBS = (SV_W + LIMB_W - 1) / LIMB_W;

  typedef logic [SCHED_W-1:0] step_t;
  typedef logic [VAR_W-1:0] var_t;
  typedef logic [SV_W-1:0] sv_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [QUAL_CHECKS-1:0] checks_t;
  typedef logic signed [LIMB_W-1:0] half_t;
  typedef logic signed [LIMB_W:0] low_t;  // zero extended

  typedef enum logic [2:0] {
    MAC_IDLE   = 3'd0,
    MAC_BW_LO  = 3'd1,
    MAC_BW_HI  = 3'd2,
    MAC_LAG    = 3'd3,
    MAC_SQUARE = 3'd4,
    MAC_VAR    = 3'd5
  } mac_op_e;

  typedef struct packed {
    mac_op_e    op;
    logic       group;
    logic [1:0] limb;   // square: limb of |T| on the short operand, the top limb first
  } mac_tag_t;

  // Window registers that the decision uses
  typedef struct packed {
    logic [4:0]  window_log2;
    logic [15:0] bw_lo;
    logic [15:0] bw_hi;
    logic [15:0] lag;
    logic [31:0] power;
    logic [15:0] clip;
    logic [15:0] var_min;
    logic [15:0] spread;
  } qual_cfg_t;

  function automatic mac_tag_t mac_schedule(input step_t at_step);
    mac_tag_t tag;
    tag = '{op: MAC_IDLE, group: 1'b0, limb: 2'd0};
    unique case (at_step)
      step_t'(STEP_BW_LO0): tag.op = MAC_BW_LO;
      step_t'(STEP_BW_HI0): tag.op = MAC_BW_HI;
      step_t'(STEP_LAG0): tag.op = MAC_LAG;
      step_t'(STEP_BW_LO1): tag = '{op: MAC_BW_LO, group: 1'b1, limb: 2'd0};
      step_t'(STEP_BW_HI1): tag = '{op: MAC_BW_HI, group: 1'b1, limb: 2'd0};
      step_t'(STEP_LAG1): tag = '{op: MAC_LAG, group: 1'b1, limb: 2'd0};
      step_t'(STEP_SQUARE0): tag = '{op: MAC_SQUARE, group: 1'b0, limb: 2'd2};
      step_t'(STEP_SQUARE0 + 1): tag = '{op: MAC_SQUARE, group: 1'b0, limb: 2'd1};
      step_t'(STEP_SQUARE0 + 2): tag = '{op: MAC_SQUARE, group: 1'b0, limb: 2'd0};
      step_t'(STEP_SQUARE1): tag = '{op: MAC_SQUARE, group: 1'b1, limb: 2'd2};
      step_t'(STEP_SQUARE1 + 1): tag = '{op: MAC_SQUARE, group: 1'b1, limb: 2'd1};
      step_t'(STEP_SQUARE1 + 2): tag = '{op: MAC_SQUARE, group: 1'b1, limb: 2'd0};
      step_t'(STEP_VAR0): tag.op = MAC_VAR;
      step_t'(STEP_VAR1): tag = '{op: MAC_VAR, group: 1'b1, limb: 2'd0};
      default: ;
    endcase
    return tag;
  endfunction

  // Largest of a running value and two new ones, from three comparisons side by side
  function automatic var_t max3(input var_t running, input var_t first, input var_t second);
    logic first_over, second_over, second_over_first;
    var_t result;
    first_over        = first > running;
    second_over       = second > running;
    second_over_first = second > first;
    if (second_over && second_over_first) begin
      result = second;
    end else if (first_over && !second_over_first) begin
      result = first;
    end else begin
      result = running;
    end
    return result;
  endfunction

  function automatic var_t min3(input var_t running, input var_t first, input var_t second);
    logic first_under, second_under, second_under_first;
    var_t result;
    first_under        = first < running;
    second_under       = second < running;
    second_under_first = second < first;
    if (second_under && second_under_first) begin
      result = second;
    end else if (first_under && !second_under_first) begin
      result = first;
    end else begin
      result = running;
    end
    return result;
  endfunction

  // STEP COUNTER
  logic                   busy_q;
  step_t                  step_q;
  logic                   active;
  step_t                  step;
  qual_cfg_t              cfg_q;
  logic                   dual_q;
  logic      [       2:0] kappa;
  logic      [       4:0] window_log2_now;
  logic      [GROUPS-1:0] decided;

  assign active = window_i.done || busy_q;
  assign step = window_i.done ? '0 : step_q;
  assign kappa = dual_q ? 3'(LANE_W - 1) : 3'(LANE_W);
  assign window_log2_now = window_i.done ? window_i.cfg.window_log2 : cfg_q.window_log2;
  assign decided = {dual_q, 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      dual_q <= 1'b0;
      cfg_q  <= '0;
    end else if (window_i.done) begin
      busy_q            <= 1'b1;
      step_q            <= step_t'(1);
      dual_q            <= window_i.mode == MODE_DUAL;
      cfg_q.window_log2 <= window_i.cfg.window_log2;
      cfg_q.bw_lo       <= window_i.cfg.bw_lo;
      cfg_q.bw_hi       <= window_i.cfg.bw_hi;
      cfg_q.lag         <= window_i.cfg.lag;
      cfg_q.power       <= window_i.cfg.power;
      cfg_q.clip        <= window_i.cfg.clip;
      cfg_q.var_min     <= window_i.cfg.var_min;
      cfg_q.spread      <= window_i.cfg.spread;
    end else if (busy_q) begin
      busy_q <= step_q != step_t'(DECIDE_STEP);
      step_q <= step_q + step_t'(1);
    end
  end

  // CHANNEL PASS
  // Two channels per step: S1(c)^2 from three partial products, V(c) = (W S2(c) - S1(c)^2) >> 2w,
  // then SV, the largest and the smallest V(c) of each group.
  logic                                    issue;
  logic [PASS_STAGES-2:0]                  pass_valid_q;
  logic [PASS_STAGES-2:0][     PAIR_W-1:0] pass_pair_q;
  logic [            1:0][ LANE_SUM_W-1:0] lane_sum_q;
  logic [            1:0][SCALED_SQ_W-1:0] scaled_sq_q;
  logic [            1:0][SCALED_SQ_W-1:0] scaled_sq_mult_q;
  logic [            1:0][SCALED_SQ_W-1:0] scaled_sq_add_q;
  logic [            1:0][  PRODUCT_W-1:0] high_high_q;
  logic [            1:0][  PRODUCT_W-1:0] high_low_q;
  logic [            1:0][  PRODUCT_W-1:0] low_low_q;
  logic [            1:0][   SQUARE_W-1:0] square_q;
  logic [            1:0][     DIFF_W-1:0] lane_diff;
  logic [            1:0][   SQUARE_W-1:0] lane_diff_q;
  var_t [            1:0]                  lane_var_q;
  logic                                    pair_group_q;
  sv_t  [     GROUPS-1:0]                  sv_q;
  var_t [     GROUPS-1:0]                  max_var_q;
  var_t [     GROUPS-1:0]                  min_var_q;
  var_t [      LANES-1:0]                  pending_var_q;  // V(c) before the decision

  assign issue = active && step < step_t'(PAIRS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= '0;
    end else begin
      pass_valid_q <= {pass_valid_q[PASS_STAGES-3:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pass_pair_q <= {pass_pair_q[PASS_STAGES-3:0], step[PAIR_W-1:0]};
  end

  // Pair select
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      lane_sum_q[slot] <= sums_i.sum_z[{step[PAIR_W-1:0], slot[0]}];
      scaled_sq_q[slot] <= SCALED_SQ_W'(sums_i.sum_zz[{step[PAIR_W-1:0], slot[0]}]) <<
          window_log2_now;
    end
  end

  // Partial products, S1 = high 2^16 + low with a signed high half
  half_t [1:0] sum_high;
  low_t  [1:0] sum_low;

  for (genvar slot = 0; slot < 2; slot++) begin : gen_halves
    assign sum_high[slot] = lane_sum_q[slot][LANE_SUM_W-1:LIMB_W];
    assign sum_low[slot]  = {1'b0, lane_sum_q[slot][LIMB_W-1:0]};
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      high_high_q[slot]      <= sum_high[slot] * sum_high[slot];
      high_low_q[slot]       <= sum_high[slot] * sum_low[slot];
      low_low_q[slot]        <= sum_low[slot] * sum_low[slot];
      scaled_sq_mult_q[slot] <= scaled_sq_q[slot];
    end
  end

  // S1^2 = high^2 2^32 + high low 2^17 + low^2, where the first and last terms do not overlap
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      square_q[slot] <= SQUARE_W'({high_high_q[slot], low_low_q[slot]} +
                                  {{(SQUARE_W - PRODUCT_W - 16) {high_low_q[slot][PRODUCT_W-1]}},
                                   high_low_q[slot], 17'b0});
      scaled_sq_add_q[slot] <= scaled_sq_mult_q[slot];
    end
  end

  // W S2 - S1^2
  for (genvar slot = 0; slot < 2; slot++) begin : gen_lane_diff
    assign lane_diff[slot] = DIFF_W'(scaled_sq_add_q[slot]) - DIFF_W'(square_q[slot]);
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      lane_diff_q[slot] <= SQUARE_W'(lane_diff[slot]);
      lane_var_q[slot]  <= var_t'(lane_diff_q[slot] >> {window_log2_now, 1'b0});
    end
  end

  // Group sums
  // The group of a pair is registered one stage ahead, and each group adds into its own sums, so the
  // mode flag only enables registers and never steers the adder's operands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_group_q <= 1'b0;
    end else begin
      pair_group_q <= dual_q && pass_pair_q[PASS_STAGES-3][PAIR_W-1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (window_i.done) begin
        sv_q[group]      <= '0;
        max_var_q[group] <= '0;
        min_var_q[group] <= '1;
      end else if (pass_valid_q[PASS_STAGES-2] && pair_group_q == 1'(group)) begin
        sv_q[group] <= sv_q[group] + sv_t'(lane_var_q[0]) + sv_t'(lane_var_q[1]);
        max_var_q[group] <= max3(max_var_q[group], lane_var_q[0], lane_var_q[1]);
        min_var_q[group] <= min3(min_var_q[group], lane_var_q[0], lane_var_q[1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_valid_q[PASS_STAGES-2]) begin
      pending_var_q <= {lane_var_q[1], lane_var_q[0], pending_var_q[LANES-1:2]};
    end
  end

  // GROUP SUM OF S1
  // Heap-ordered adder tree: node n sums nodes 2n and 2n+1, the leaves are the channels, node 1 is the
  // single-mode group and nodes 2 and 3 are the dual-mode groups.
  total_t [ LANES-1:1] tree_q;
  total_t [GROUPS-1:0] total;
  total_t [GROUPS-1:0] total_abs_q;  // |T|

  function automatic total_t tree_child(input total_t [LANES-1:1] nodes,
                                        input logic signed [LANES-1:0][LANE_SUM_W-1:0] leaves,
                                        input int unsigned index);
    total_t child;
    if (index >= LANES) begin
      child = total_t'($signed(leaves[index-LANES]));
    end else begin
      child = nodes[index];
    end
    return child;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned node = 1; node < LANES; node++) begin
      tree_q[node] <= tree_child(tree_q, sums_i.sum_z, 2 * node) +
          tree_child(tree_q, sums_i.sum_z, 2 * node + 1);
    end
  end

  assign total[0] = dual_q ? tree_q[2] : tree_q[1];
  assign total[1] = tree_q[3];

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      total_abs_q[group] <= total[group][TOTAL_W-1] ? -total[group] : total[group];
    end
  end

  // SHARED MULTIPLY-ACCUMULATE
  // A long operand of up to WSUM_W bits times a 16-bit operand, in four limbs. It serves the ratio
  // checks, |T|^2 one limb of |T| at a time, and QUAL_VAR x G.
  mac_tag_t                                       issue_tag;
  mac_tag_t                                       tag_issue_q;
  mac_tag_t                                       tag_mult_q;
  mac_tag_t                                       tag_sum_q;
  mac_tag_t                                       tag_acc_q;
  logic     [          WSUM_W-1:0]                mac_long;
  logic     [          LIMB_W-1:0]                mac_short;
  logic     [          WSUM_W-1:0]                mac_long_q;
  logic     [          LIMB_W-1:0]                mac_short_q;
  logic     [       MAC_LIMBS-1:0][PRODUCT_W-1:0] mac_product_q;
  logic     [MAC_LIMBS*LIMB_W-1:0]                mac_long_wide;
  logic     [      MAC_PART_W-1:0]                mac_part_q;
  logic     [       MAC_ACC_W-1:0]                mac_acc_q;
  logic                                           mac_chain;
  var_t     [          GROUPS-1:0]                group_var_q;  // G

  assign issue_tag = active ? mac_schedule(step) : '{op: MAC_IDLE, group: 1'b0, limb: 2'd0};

  always_comb begin
    mac_long  = '0;
    mac_short = '0;
    unique case (issue_tag.op)
      MAC_BW_LO: begin
        mac_long  = sums_i.group[issue_tag.group].sum_p;
        mac_short = cfg_q.bw_lo;
      end
      MAC_BW_HI: begin
        mac_long  = sums_i.group[issue_tag.group].sum_p;
        mac_short = cfg_q.bw_hi;
      end
      MAC_LAG: begin
        mac_long  = sums_i.group[issue_tag.group].sum_c1;
        mac_short = cfg_q.lag;
      end
      MAC_SQUARE: begin
        mac_long  = WSUM_W'(total_abs_q[issue_tag.group]);
        mac_short = LIMB_W'(total_abs_q[issue_tag.group] >> (LIMB_W * issue_tag.limb));
      end
      MAC_VAR: begin
        mac_long  = WSUM_W'(group_var_q[issue_tag.group]);
        mac_short = cfg_q.var_min;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_issue_q <= '{op: MAC_IDLE, group: 1'b0, limb: 2'd0};
      tag_mult_q  <= '{op: MAC_IDLE, group: 1'b0, limb: 2'd0};
      tag_sum_q   <= '{op: MAC_IDLE, group: 1'b0, limb: 2'd0};
      tag_acc_q   <= '{op: MAC_IDLE, group: 1'b0, limb: 2'd0};
    end else begin
      tag_issue_q <= issue_tag;
      tag_mult_q  <= tag_issue_q;
      tag_sum_q   <= tag_mult_q;
      tag_acc_q   <= tag_sum_q;
    end
  end

  assign mac_long_wide = (MAC_LIMBS * LIMB_W)'(mac_long_q);
  assign mac_chain = tag_sum_q.op == MAC_SQUARE && tag_sum_q.limb != 2'd2;

  always_ff @(posedge clk_i) begin
    mac_long_q  <= mac_long;
    mac_short_q <= mac_short;
    for (int unsigned limb = 0; limb < MAC_LIMBS; limb++) begin
      mac_product_q[limb] <= mac_long_wide[LIMB_W*limb+:LIMB_W] * mac_short_q;
    end
    // Limbs 0 and 2, and limbs 1 and 3, do not overlap.
    mac_part_q <= MAC_PART_W'({mac_product_q[2], mac_product_q[0]}) +
        (MAC_PART_W'({mac_product_q[3], mac_product_q[1]}) << LIMB_W);
    mac_acc_q <= mac_chain ? (mac_acc_q << LIMB_W) + MAC_ACC_W'(mac_part_q) :
        MAC_ACC_W'(mac_part_q);
  end

  // MAC RESULTS
  logic [   MAC_ACC_W-1:0]                  ratio_lhs;
  logic                                     ratio_greater;
  logic                                     ratio_equal;
  logic [      GROUPS-1:0][SCALED_SP_W-1:0] scaled_sp_q;  // K W SP
  logic [GROUP_DIFF_W-1:0]                  group_diff;
  logic [ SCALED_SP_W-1:0]                  group_diff_q;
  logic                                     group_diff_valid_q;
  logic                                     group_diff_group_q;
  logic [      GROUPS-1:0][  VAR_CMP_W-1:0] var_scaled_q;  // QUAL_VAR K G
  logic [      GROUPS-1:0]                  bw_lo_ok_q;
  logic [      GROUPS-1:0]                  bw_hi_ok_q;
  logic [      GROUPS-1:0]                  lag_ok_q;

  assign ratio_lhs = tag_acc_q.op == MAC_LAG ?
      MAC_ACC_W'(sums_i.group[tag_acc_q.group].sum_c2) << 12 :
      MAC_ACC_W'(sums_i.group[tag_acc_q.group].sum_c1) << 14;
  assign ratio_greater = ratio_lhs > mac_acc_q;
  assign ratio_equal = ratio_lhs == mac_acc_q;
  assign group_diff = GROUP_DIFF_W'(scaled_sp_q[tag_acc_q.group]) - GROUP_DIFF_W'(mac_acc_q);

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      scaled_sp_q[group] <= SCALED_SP_W'(sums_i.group[group].sum_p) << (cfg_q.window_log2 + 5'(kappa));
    end

    unique case (tag_acc_q.op)
      MAC_BW_LO: bw_lo_ok_q[tag_acc_q.group] <= ratio_greater || ratio_equal;
      MAC_BW_HI: bw_hi_ok_q[tag_acc_q.group] <= !ratio_greater;
      MAC_LAG:   lag_ok_q[tag_acc_q.group] <= ratio_greater;
      MAC_VAR:   var_scaled_q[tag_acc_q.group] <= VAR_CMP_W'(mac_acc_q) << kappa;
      default:   ;
    endcase

    group_diff_q       <= SCALED_SP_W'(group_diff);
    group_diff_group_q <= tag_acc_q.group;
    if (group_diff_valid_q) begin
      group_var_q[group_diff_group_q] <= var_t'(group_diff_q >> {window_log2_now + 5'(kappa), 1'b0});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_diff_valid_q <= 1'b0;
    end else begin
      group_diff_valid_q <= tag_acc_q.op == MAC_SQUARE && tag_acc_q.limb == 2'd0;
    end
  end

  // POWER FLOOR, CLIPS AND VARIANCE RATIO
  logic [POWER_FLOOR_W-1:0] power_floor_q;
  logic [       GROUPS-1:0] power_ok_q;
  logic [       GROUPS-1:0] clip_ok_q;
  logic [       GROUPS-1:0] var_ok_q;

  always_ff @(posedge clk_i) begin
    power_floor_q <= POWER_FLOOR_W'(cfg_q.power) << (cfg_q.window_log2 + 5'(kappa));
    for (int unsigned group = 0; group < GROUPS; group++) begin
      power_ok_q[group] <= sums_i.group[group].sum_p >= WSUM_W'(power_floor_q);
      clip_ok_q[group]  <= sums_i.group[group].clips < cfg_q.clip;
      var_ok_q[group]   <= (VAR_CMP_W'(sv_q[group]) << 16) > var_scaled_q[group];
    end
  end

  // VARIANCE SPREAD
  // abs(K V(c) - SV) 2^16 <= QUAL_SPREAD SV holds for every channel exactly when it holds for the
  // largest and the smallest V(c), so only those two are compared. One multiplier takes both groups.
  logic                                             spread_group;
  logic        [SV_LIMBS*LIMB_W-1:0]                spread_sv_wide;
  logic        [       SV_LIMBS-1:0][PRODUCT_W-1:0] spread_product_q;
  logic        [  SPREAD_STAGES-2:0]                spread_valid_q;
  logic        [  SPREAD_STAGES-2:0]                spread_group_q;
  sv_t         [  SPREAD_STAGES-2:0]                spread_sv_q;
  var_t        [  SPREAD_STAGES-2:0]                spread_max_q;
  var_t        [  SPREAD_STAGES-2:0]                spread_min_q;
  logic        [  SPREAD_PART_W-1:0]                spread_part_q;  // QUAL_SPREAD SV
  logic signed [   SPREAD_CMP_W-1:0]                spread_upper;
  logic signed [   SPREAD_CMP_W-1:0]                spread_lower;
  logic        [         GROUPS-1:0]                spread_ok_q;

  assign spread_group   = dual_q && step >= step_t'(SPREAD_SWITCH);
  assign spread_sv_wide = (SV_LIMBS * LIMB_W)'(sv_q[spread_group]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spread_valid_q <= '0;
    end else begin
      spread_valid_q <= {spread_valid_q[SPREAD_STAGES-3:0], busy_q};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned limb = 0; limb < SV_LIMBS; limb++) begin
      spread_product_q[limb] <= spread_sv_wide[LIMB_W*limb+:LIMB_W] * cfg_q.spread;
    end
    spread_group_q <= {spread_group_q[SPREAD_STAGES-3:0], spread_group};
    spread_sv_q <= {spread_sv_q[SPREAD_STAGES-3:0], sv_q[spread_group]};
    spread_max_q <= {spread_max_q[SPREAD_STAGES-3:0], max_var_q[spread_group]};
    spread_min_q <= {spread_min_q[SPREAD_STAGES-3:0], min_var_q[spread_group]};
    spread_part_q  <= SPREAD_PART_W'({spread_product_q[2], spread_product_q[0]}) +
        (SPREAD_PART_W'(spread_product_q[1]) << LIMB_W);
    if (spread_valid_q[SPREAD_STAGES-2]) begin
      spread_ok_q[spread_group_q[SPREAD_STAGES-2]] <= spread_upper >= 0 && spread_lower >= 0;
    end
  end

  // SV 2^16 + QUAL_SPREAD SV - K max V 2^16, and K min V 2^16 - SV 2^16 + QUAL_SPREAD SV
  assign spread_upper = (SPREAD_CMP_W'(spread_sv_q[SPREAD_STAGES-2]) << 16) +
      SPREAD_CMP_W'(spread_part_q) -
      (SPREAD_CMP_W'(spread_max_q[SPREAD_STAGES-2]) << (5'(kappa) + 5'd16));
  assign spread_lower = (SPREAD_CMP_W'(spread_min_q[SPREAD_STAGES-2]) << (5'(kappa) + 5'd16)) -
      (SPREAD_CMP_W'(spread_sv_q[SPREAD_STAGES-2]) << 16) + SPREAD_CMP_W'(spread_part_q);

  // DECISION
  checks_t [GROUPS-1:0] checks;
  logic                 decide_q;
  logic    [GROUPS-1:0] pass_q;
  checks_t [GROUPS-1:0] fails_q;

  for (genvar group = 0; group < GROUPS; group++) begin : gen_checks
    assign checks[group] = {
      spread_ok_q[group],
      var_ok_q[group],
      clip_ok_q[group],
      power_ok_q[group],
      lag_ok_q[group],
      bw_hi_ok_q[group],
      bw_lo_ok_q[group]
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q <= 1'b0;
      pass_q   <= '0;
      fails_q  <= '0;
    end else begin
      decide_q <= busy_q && step_q == step_t'(DECIDE_STEP);
      if (busy_q && step_q == step_t'(DECIDE_STEP)) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          pass_q[group]  <= decided[group] && &checks[group];
          fails_q[group] <= ~checks[group];
        end
      end
    end
  end

  assign decision_o.decide = decide_q;
  assign decision_o.pass   = pass_q;

  // STATUS
  // The restart clear of the counts and of the previous decision waits until the estimators take
  // the restart slot, so the decision of a window that ended just before the restart still counts.
  localparam int unsigned RESTART_STAGES = LATENCY + EST_DELAY - 17;  // pulse after edge R + 16

  logic restart_clear;

  tic_est_delay #(
      .WIDTH (1),
      .STAGES(RESTART_STAGES),
      .RESET (1'b1)
  ) u_restart_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(window_i.restart),
      .data_o(restart_clear)
  );

  logic    [GROUPS-1:0] qualified_q;
  checks_t [GROUPS-1:0] reasons_q;
  count_t  [GROUPS-1:0] count_q;
  logic    [GROUPS-1:0] since_pass_q;  // previous decision since the restart passed
  var_t    [ LANES-1:0] variance_q;
  logic    [GROUPS-1:0] loss;

  for (genvar group = 0; group < GROUPS; group++) begin : gen_loss
    assign loss[group] = decide_q && decided[group] && !pass_q[group] && since_pass_q[group];
  end

  count_t [GROUPS-1:0] count_d;
  logic   [GROUPS-1:0] since_pass_d;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      count_d[group]      = count_q[group];
      since_pass_d[group] = since_pass_q[group];
      if (decide_q && decided[group]) begin
        since_pass_d[group] = pass_q[group];
        if (pass_q[group] && count_q[group] != '1) begin
          count_d[group] = count_q[group] + count_t'(1);
        end
      end
      if (restart_clear) begin
        count_d[group]      = '0;
        since_pass_d[group] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qualified_q  <= '0;
      reasons_q    <= '0;
      count_q      <= '0;
      since_pass_q <= '0;
      variance_q   <= '0;
    end else begin
      count_q      <= count_d;
      since_pass_q <= since_pass_d;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        if (decide_q && decided[group]) begin
          reasons_q[group]   <= fails_q[group];
          qualified_q[group] <= pass_q[group];
        end
      end
      if (decide_q) begin
        variance_q <= pending_var_q;
      end
    end
  end

  assign status_o.reasons   = reasons_q;
  assign status_o.qualified = qualified_q;
  assign status_o.count     = count_q;
  assign status_o.loss      = loss;
  assign status_o.variance  = variance_q;

  // UNUSED
  logic unused_window;
  assign unused_window = ^{
    window_i.start,
    window_i.gen,
    window_i.cfg.enable,
    window_i.cfg.recursive,
    window_i.cfg.beta_k,
    window_i.cfg.block_log2,
    window_i.cfg.est_ref,
    window_i.cfg.sigma2,
    window_i.cfg.track_init,
    window_i.cfg.track_floor,
    window_i.cfg.offset_shift,
    window_i.cfg.gain_shift,
    window_i.cfg.acq_passes,
    window_i.cfg.acq_settled,
    window_i.cfg.trim_threshold,
    window_i.cfg.learn_period,
    window_i.cfg.learn_shift,
    window_i.cfg.weight,
    window_i.cfg.filter
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_QUAL_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  // Static schedule: every operand is ready when its step comes, and the spread check lands by the
  // decision step.
  if (MAC_LIMBS != 4 || SV_LIMBS != 3 || STEP_SQUARE0 < TOTAL_READY
      || PAIRS + PASS_STAGES + SPREAD_STAGES - 1 > DECIDE_STEP
      || STEP_VAR1 + MAC_STAGES + 2 > DECIDE_STEP || STEP_LAG1 >= STEP_VAR0
      || PAIRS > DECIDE_STEP) begin : gen_schedule_error
    $error("tic_qual schedule does not fit in CAL_DECIDE - CAL_SUMS");
  end

  `TIC_QUAL_ASSERT(a_done_idle, window_i.done |-> !busy_q)
  `TIC_QUAL_ASSERT(
      a_window_log2_range,
      window_i.done |-> window_i.cfg.window_log2 >= 5'(WINDOW_LOG2_MIN) && window_i.cfg.window_log2 <= 5'(WINDOW_LOG2_MAX))
  `TIC_QUAL_ASSERT(a_sums_stable, busy_q |-> $stable(sums_i))
  `TIC_QUAL_ASSERT(a_decide_step, window_i.done |-> ##(DECIDE_STEP+1) decide_q)
  `TIC_QUAL_ASSERT(a_decide_pulse, decide_q |=> !decide_q)
  `TIC_QUAL_ASSERT(a_single_group1, decide_q && !dual_q |-> !pass_q[1])
  `TIC_QUAL_ASSERT(a_loss_with_decide, |loss |-> decide_q)
  `TIC_QUAL_ASSERT(
      a_pair_group,
      pass_valid_q[PASS_STAGES-2] |-> pair_group_q == (dual_q && pass_pair_q[PASS_STAGES-2][PAIR_W-1]))

  // Cauchy-Schwarz: sums of one window never give a negative variance.
  `TIC_QUAL_ASSERT(a_lane_variance_sign,
                   pass_valid_q[2] |-> !lane_diff[0][DIFF_W-1] && !lane_diff[1][DIFF_W-1])
  `TIC_QUAL_ASSERT(
      a_lane_variance_width,
      pass_valid_q[3] |-> (lane_diff_q[0] >> {window_log2_now, 1'b0}) >> VAR_W == '0 && (lane_diff_q[1] >> {window_log2_now, 1'b0}) >> VAR_W == '0)

  // The same for the group, where it is decided.
  `TIC_QUAL_ASSERT(
      a_group_variance_sign,
      tag_acc_q.op == MAC_SQUARE && tag_acc_q.limb == 2'd0 && decided[tag_acc_q.group] |-> !group_diff[GROUP_DIFF_W-1])
  `TIC_QUAL_ASSERT(
      a_group_variance_width,
      group_diff_valid_q && decided[group_diff_group_q] |-> (group_diff_q >> {window_log2_now + 5'(kappa), 1'b0}) >> VAR_W == '0)

  `undef TIC_QUAL_ASSERT
`endif

endmodule
