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
  localparam int unsigned SHIFT_LOAD = PASS_STAGES - 3;  // pair issue to its V' shift
  localparam int unsigned SQUARE_STAGES = PASS_STAGES + 1;  // pair issue to SQ
  localparam int unsigned SPREAD_STAGES = 2;  // SQ to spread check
  localparam int unsigned SCALE_STAGES = 3;  // window done to 2w + t
  localparam int unsigned MAC_STAGES = 4;  // issue to result
  localparam int unsigned GROUP_VAR_STAGES = 2;  // result to G
  localparam int unsigned BOUND_STAGES = 4;  // G to spread bound
  localparam int unsigned BOUND_ROOT = 1;  // G to QUAL_SPREAD K G' in the squarer
  localparam int unsigned BOUND_SQUARE = 2;  // G to its square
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
  localparam int unsigned STEP_SUM_SQUARE0 = PAIRS / 2 - 1 + PASS_STAGES;  // squarer takes SV'
  localparam int unsigned STEP_SUM_SQUARE1 = PAIRS - 1 + PASS_STAGES;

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
  localparam int unsigned LENGTH_W = $clog2(WSUM_W + 1);  // bitlen(SP)
  localparam int unsigned NARROW_SHIFT_W = LENGTH_W + 1;  // 2w + t
  localparam int unsigned NARROW_SUM_W = LIMB_W + LANE_W;  // SV'
  localparam int unsigned SQUARE_SUM_W = PRODUCT_W + LANE_W;  // SQ
  localparam int unsigned HIGH_W = NARROW_SUM_W - LIMB_W;  // SV' above its low limb
  localparam int unsigned DEVIATION_W = SQUARE_SUM_W + LANE_W;  // SD
  localparam int unsigned BOUND_SCALE = 33;
  localparam int unsigned DEVIATION_CUT = 2 * PRODUCT_W - BOUND_SCALE;  // SD fails from 2^31 up
  localparam int unsigned BOUND_UPPER_W = 2 * PRODUCT_W - (LIMB_W + 1);

  typedef logic [SCHED_W-1:0] step_t;
  typedef logic [VAR_W-1:0] var_t;
  typedef logic [SV_W-1:0] sv_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [QUAL_CHECKS-1:0] checks_t;
  typedef logic [LENGTH_W-1:0] length_t;
  typedef logic [NARROW_SHIFT_W-1:0] narrow_shift_t;
  typedef logic [LIMB_W-1:0] narrow_t;
  typedef logic [DEVIATION_CUT-1:0] deviation_t;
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

  function automatic length_t bitlen(input logic [WSUM_W-1:0] value);
    length_t length = '0;
    for (int unsigned b = 0; b < WSUM_W; b++) begin
      if (value[b]) length = length_t'(b + 1);
    end
    return length;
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
  // then SV of each group.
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
        sv_q[group] <= '0;
      end else if (pass_valid_q[PASS_STAGES-2] && pair_group_q == 1'(group)) begin
        sv_q[group] <= sv_q[group] + sv_t'(lane_var_q[0]) + sv_t'(lane_var_q[1]);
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
  // Per group t = max(0, bitlen(SP) - w - 16) and the V'(c) shift 2w + t, from SP that is stable from
  // step 0, so both are ready before the first pair reaches its shifter.
  length_t       [GROUPS-1:0] power_length_q;  // bitlen(SP)
  length_t       [GROUPS-1:0] scale_q;  // t
  narrow_shift_t [GROUPS-1:0] narrow_shift_q;  // 2w + t

  function automatic length_t excess_length(input length_t length, input logic [4:0] window_log2);
    length_t limit;
    limit = length_t'(window_log2) + length_t'(LIMB_W);
    return length > limit ? length - limit : '0;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      power_length_q[group] <= bitlen(sums_i.group[group].sum_p);
      scale_q[group] <= excess_length(power_length_q[group], cfg_q.window_log2);
      narrow_shift_q[group] <= narrow_shift_t'({cfg_q.window_log2, 1'b0}) +
          narrow_shift_t'(scale_q[group]);
    end
  end

  // V'(c) beside V(c), and its square
  logic                               shift_group;
  narrow_shift_t                      pair_shift_q;
  narrow_t       [1:0]                narrow_var_q;  // V'(c)
  logic          [1:0][PRODUCT_W-1:0] narrow_square_q;

  assign shift_group = dual_q && pass_pair_q[SHIFT_LOAD-1][PAIR_W-1];

  always_ff @(posedge clk_i) begin
    pair_shift_q <= narrow_shift_q[shift_group];
    for (int unsigned slot = 0; slot < 2; slot++) begin
      narrow_var_q[slot]    <= narrow_t'(lane_diff_q[slot] >> pair_shift_q);
      narrow_square_q[slot] <= narrow_var_q[slot] * narrow_var_q[slot];
    end
  end

  // SV' and SQ
  // One accumulator of each serves both groups. The first pair of group 1 reloads it in the cycle in
  // which the stage below takes the last sum of group 0.
  logic [      PAIR_W-1:0] pair_place;  // pair within its group
  logic [      PAIR_W-1:0] last_place;
  logic [NARROW_SUM_W-1:0] narrow_sum_q;  // SV'
  logic                    square_valid_q;
  logic                    square_first_q;
  logic                    square_last_q;
  logic                    square_group_q;
  logic [SQUARE_SUM_W-1:0] square_sum_q;  // SQ

  assign pair_place = pass_pair_q[PASS_STAGES-2] & {!dual_q, {(PAIR_W - 1) {1'b1}}};
  assign last_place = dual_q ? PAIR_W'(PAIRS / 2 - 1) : PAIR_W'(PAIRS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= pass_valid_q[PASS_STAGES-2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_valid_q[PASS_STAGES-2]) begin
      narrow_sum_q <= (pair_place == '0 ? '0 : narrow_sum_q) + NARROW_SUM_W'(narrow_var_q[0]) +
          NARROW_SUM_W'(narrow_var_q[1]);
    end
    square_first_q <= pair_place == '0;
    square_last_q  <= pair_place == last_place;
    square_group_q <= pair_group_q;
    if (square_valid_q) begin
      square_sum_q <= (square_first_q ? '0 : square_sum_q) + SQUARE_SUM_W'(narrow_square_q[0]) +
          SQUARE_SUM_W'(narrow_square_q[1]);
    end
  end

  // K G', from G as soon as the group has it
  logic    [BOUND_STAGES-1:0] bound_valid_q;
  logic    [BOUND_STAGES-1:0] bound_group_q;
  var_t                       group_var_scaled;  // G'
  logic    [VAR_W+LANE_W-1:0] narrow_group;
  narrow_t                    narrow_group_q;  // K G'

  assign group_var_scaled = group_var_q[bound_group_q[0]] >> scale_q[bound_group_q[0]];
  assign narrow_group = (VAR_W + LANE_W)'(group_var_scaled) << kappa;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_valid_q <= '0;
    end else begin
      bound_valid_q <= {bound_valid_q[BOUND_STAGES-2:0], group_diff_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    bound_group_q  <= {bound_group_q[BOUND_STAGES-2:0], group_diff_group_q};
    narrow_group_q <= narrow_t'(narrow_group);
  end

  // Shared squarer
  // Squares x = high 2^16 + low in 16-bit limbs: SV' in the cycle after a group's last sum, and the
  // bound root QUAL_SPREAD K G' a cycle after the cross multiplier has formed it. None of these
  // steps meet.
  logic    [PRODUCT_W-1:0] square_operand;
  narrow_t                 cross_high;
  narrow_t                 cross_low;
  logic    [PRODUCT_W-1:0] square_high_q;  // high^2
  logic    [PRODUCT_W-1:0] square_cross_q;  // high low, or the bound root
  logic    [PRODUCT_W-1:0] square_low_q;  // low^2

  assign square_operand = square_valid_q && square_last_q ? PRODUCT_W'(narrow_sum_q) :
      square_cross_q;
  assign cross_high = bound_valid_q[BOUND_ROOT] ? narrow_group_q :
      square_operand[PRODUCT_W-1:LIMB_W];
  assign cross_low = bound_valid_q[BOUND_ROOT] ? cfg_q.spread : square_operand[LIMB_W-1:0];

  always_ff @(posedge clk_i) begin
    square_high_q  <= square_operand[PRODUCT_W-1:LIMB_W] * square_operand[PRODUCT_W-1:LIMB_W];
    square_cross_q <= cross_high * cross_low;
    square_low_q   <= square_operand[LIMB_W-1:0] * square_operand[LIMB_W-1:0];
  end

  // SD = K SQ - SV'^2
  logic                       deviation_valid_q;
  logic                       deviation_group_q;
  logic       [DEVIATION_W:0] deviation;  // with its borrow
  deviation_t [   GROUPS-1:0] deviation_q;
  logic       [   GROUPS-1:0] deviation_over_q;  // SD >= 2^31

  assign deviation = ((DEVIATION_W + 1)'(square_sum_q) << kappa) -
      (DEVIATION_W + 1)'({square_high_q[2*HIGH_W-1:0], square_low_q}) -
      ((DEVIATION_W + 1)'(square_cross_q[HIGH_W+LIMB_W-1:0]) << (LIMB_W + 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deviation_valid_q <= 1'b0;
    end else begin
      deviation_valid_q <= square_valid_q && square_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    deviation_group_q <= square_group_q;
    if (deviation_valid_q) begin
      deviation_q[deviation_group_q]      <= deviation_t'(deviation);
      deviation_over_q[deviation_group_q] <= deviation[DEVIATION_W-1:DEVIATION_CUT] != '0;
    end
  end

  // (QUAL_SPREAD K G')^2 >> 33
  logic       [BOUND_UPPER_W-1:0] bound_upper;  // square >> 17
  deviation_t [       GROUPS-1:0] bound_q;

  assign bound_upper = {square_high_q, square_low_q[PRODUCT_W-1:LIMB_W+1]} +
      BOUND_UPPER_W'(square_cross_q);

  always_ff @(posedge clk_i) begin
    if (bound_valid_q[BOUND_STAGES-1]) begin
      bound_q[bound_group_q[BOUND_STAGES-1]] <=
          deviation_t'(bound_upper >> (BOUND_SCALE - LIMB_W - 1));
    end
  end

  // Check
  logic [GROUPS-1:0] spread_ok_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      spread_ok_q[group] <= !deviation_over_q[group] && deviation_q[group] <= bound_q[group];
    end
  end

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

  function automatic bit squarer_taken(input int unsigned at_step);
    return at_step == STEP_VAR0 + BOUND_ROOT || at_step == STEP_VAR0 + BOUND_SQUARE ||
        at_step == STEP_VAR1 + BOUND_ROOT || at_step == STEP_VAR1 + BOUND_SQUARE;
  endfunction

  localparam bit SQUARER_CLASH = squarer_taken(STEP_SUM_SQUARE0) || squarer_taken(STEP_SUM_SQUARE1);

  // Static schedule: every operand is ready when its step comes, and the spread check of each group
  // lands by the decision step.
  if (MAC_LIMBS != 4 || STEP_SQUARE0 < TOTAL_READY || SCALE_STAGES > SHIFT_LOAD
      || PAIRS + SQUARE_STAGES + SPREAD_STAGES - 1 > DECIDE_STEP
      || STEP_VAR1 + BOUND_STAGES + 1 > DECIDE_STEP
      || STEP_VAR1 + BOUND_ROOT <= STEP_VAR0 + BOUND_SQUARE || SQUARER_CLASH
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

  // Spread check: operands within their limbs and loaded between the shift and the decision
  `TIC_QUAL_ASSERT(
      a_narrow_variance_width,
      pass_valid_q[SHIFT_LOAD] |-> (lane_diff_q[0] >> pair_shift_q) >> LIMB_W == '0 && (lane_diff_q[1] >> pair_shift_q) >> LIMB_W == '0)
  `TIC_QUAL_ASSERT(a_narrow_group_width,
                   bound_valid_q[0] && decided[bound_group_q[0]] |-> narrow_group >> LIMB_W == '0)
  `TIC_QUAL_ASSERT(
      a_squarer_shared,
      square_valid_q && square_last_q |-> !bound_valid_q[BOUND_ROOT] && !bound_valid_q[BOUND_SQUARE])
  `TIC_QUAL_ASSERT(a_squarer_bound, bound_valid_q[BOUND_ROOT] |-> !bound_valid_q[BOUND_SQUARE])
  `TIC_QUAL_ASSERT(a_deviation_sign, deviation_valid_q |-> !deviation[DEVIATION_W])
  `TIC_QUAL_ASSERT(a_deviation_group, deviation_valid_q |-> decided[deviation_group_q])
  `TIC_QUAL_ASSERT(a_shift_ready,
                   pass_valid_q[SHIFT_LOAD-1] |-> busy_q && step_q >= step_t'(SCALE_STAGES))
  `TIC_QUAL_ASSERT(a_deviation_in_time,
                   deviation_valid_q |-> busy_q && step_q < step_t'(DECIDE_STEP - 1))
  `TIC_QUAL_ASSERT(a_bound_in_time,
                   bound_valid_q[BOUND_STAGES-1] |-> busy_q && step_q < step_t'(DECIDE_STEP - 1))

  `undef TIC_QUAL_ASSERT
`endif

endmodule
