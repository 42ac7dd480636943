// Calibration plane registers of the APB port: estimator settings, status and tracker coefficients.
module tic_csr_cal
  import tic_pkg::*;
  import tic_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // First access cycle
    input  logic              access_i,
    input  logic [APB_AW-1:2] addr_i,
    input  logic [APB_DW-1:0] wdata_i,
    output logic              hit_o,
    output logic              writable_o,

    // Completing cycle
    input  logic              write_i,
    input  logic [APB_DW-1:0] write_data_i,
    output logic [APB_DW-1:0] read_data_o,

    input  qual_status_t              qual_status_i,
    input  cal_status_t               cal_status_i,
    input  logic         [GROUPS-1:0] committed_valid_i,
    output cal_cfg_t                  cfg_o,
    output logic                      ref_change_o
);

  localparam int unsigned COEF_INDEX_W = $clog2(WEIGHTS);

  // ADDRESS DECODE
  cal_sel_e                     sel_d;
  cal_sel_e                     sel_q;
  logic      [  CAL_WORD_W-1:0] word_index;
  logic      [COEF_INDEX_W-1:0] coef_index_d;
  logic      [COEF_INDEX_W-1:0] coef_index_q;
  mode_e                        coef_mode_d;
  mode_e                        coef_mode_q;
  lane_idx_t                    lane_q;
  logic      [             3:0] track_row;
  logic                         cal_space;

  assign cal_space  = addr_i[APB_AW-1:CAL_PAGE_LSB+CAL_PAGE_W] == 4'h1;
  assign word_index = addr_i[2+:CAL_WORD_W];
  assign track_row  = addr_i[7:4];

  always_comb begin
    sel_d        = CAL_NONE;
    coef_index_d = addr_i[2+:COEF_INDEX_W];
    coef_mode_d  = MODE_SINGLE;
    if (cal_space) begin
      case (addr_i[CAL_PAGE_LSB+:CAL_PAGE_W])
        PAGE_CAL_WORDS: begin
          case (word_index)
            WORD_EST_CTRL:       sel_d = CAL_EST_CTRL;
            WORD_EST_WINDOW:     sel_d = CAL_EST_WINDOW;
            WORD_EST_SIGMA2:     sel_d = CAL_EST_SIGMA2;
            WORD_QUAL_BW_LO:     sel_d = CAL_QUAL_BW_LO;
            WORD_QUAL_BW_HI:     sel_d = CAL_QUAL_BW_HI;
            WORD_QUAL_LAG:       sel_d = CAL_QUAL_LAG;
            WORD_QUAL_POWER:     sel_d = CAL_QUAL_POWER;
            WORD_QUAL_CLIP:      sel_d = CAL_QUAL_CLIP;
            WORD_QUAL_VAR:       sel_d = CAL_QUAL_VAR;
            WORD_QUAL_SPREAD:    sel_d = CAL_QUAL_SPREAD;
            WORD_QUAL_STATUS:    sel_d = CAL_QUAL_STATUS;
            WORD_QUAL_COUNT:     sel_d = CAL_QUAL_COUNT;
            WORD_TRACK_GAIN:     sel_d = CAL_TRACK_GAIN;
            WORD_OG_GAIN:        sel_d = CAL_OG_GAIN;
            WORD_ACQ_PASSES:     sel_d = CAL_ACQ_PASSES;
            WORD_ACQ_SETTLED:    sel_d = CAL_ACQ_SETTLED;
            WORD_TRIM_THRESHOLD: sel_d = CAL_TRIM_THRESHOLD;
            WORD_LEARN_PERIOD:   sel_d = CAL_LEARN_PERIOD;
            WORD_LEARN_SHIFT:    sel_d = CAL_LEARN_SHIFT;
            WORD_EST_STATUS:     sel_d = CAL_EST_STATUS;
            WORD_OG_COUNT:       sel_d = CAL_OG_COUNT;
            default:             sel_d = CAL_NONE;
          endcase
        end
        PAGE_ACQ_EST: begin
          if (32'(word_index) < LANES) begin
            sel_d = CAL_ACQ_EST;
          end
        end
        PAGE_TRACK: begin
          case (track_row)
            TRACK_WEIGHT_SINGLE_ROW, TRACK_WEIGHT_SINGLE_ROW + 4'h1,
                TRACK_WEIGHT_DUAL_ROW, TRACK_WEIGHT_DUAL_ROW + 4'h1: begin
              coef_mode_d = mode_e'(track_row[1]);
              if (32'(coef_index_d) < WEIGHTS) begin
                sel_d = CAL_WEIGHT;
              end
            end
            TRACK_FILTER_SINGLE_ROW, TRACK_FILTER_DUAL_ROW: begin
              coef_index_d = COEF_INDEX_W'(addr_i[3:2]);
              coef_mode_d  = mode_e'(track_row[0]);
              if (32'(coef_index_d) < FILTER_TAPS) begin
                sel_d = CAL_FILTER;
              end
            end
            default: sel_d = CAL_NONE;
          endcase
        end
        default: sel_d = CAL_NONE;
      endcase
    end
  end

  assign hit_o = sel_d != CAL_NONE;

  // WRITE CHECK
  // verilator lint_off UNUSEDSIGNAL // reserved bits of the register views are checked by the masks
  est_ctrl_reg_t   est_ctrl_in;
  track_gain_reg_t track_gain_in;
  og_gain_reg_t    og_gain_in;
  // verilator lint_on UNUSEDSIGNAL
  logic            signed_half;

  assign est_ctrl_in = est_ctrl_reg_t'(wdata_i);
  assign track_gain_in = track_gain_reg_t'(wdata_i);
  assign og_gain_in = og_gain_reg_t'(wdata_i);
  assign signed_half = (&wdata_i[APB_DW-1:TRACK_COEF_W-1]) || (~|wdata_i[APB_DW-1:TRACK_COEF_W-1]);

  function automatic logic in_range(logic [APB_DW-1:0] value, int unsigned low, int unsigned high);
    return (value >= low) && (value <= high);
  endfunction

  always_comb begin
    case (sel_d)
      CAL_EST_CTRL: begin
        writable_o = ((wdata_i & ~EST_CTRL_MASK) == '0) &&
            in_range(APB_DW'(est_ctrl_in.beta_k), BETA_K_MIN, BETA_K_MAX) &&
            in_range(APB_DW'(est_ctrl_in.block_log2), BLOCK_LOG2_MIN, BLOCK_LOG2_MAX) &&
            (32'(est_ctrl_in.est_ref) < LANES);
      end
      CAL_EST_WINDOW: begin
        writable_o = ((wdata_i & ~WINDOW_MASK) == '0) &&
            in_range(wdata_i, WINDOW_LOG2_MIN, WINDOW_LOG2_MAX);
      end
      CAL_EST_SIGMA2, CAL_QUAL_POWER: writable_o = 1'b1;
      CAL_QUAL_BW_LO, CAL_QUAL_BW_HI, CAL_QUAL_LAG, CAL_QUAL_CLIP, CAL_QUAL_VAR, CAL_QUAL_SPREAD: begin
        writable_o = (wdata_i & ~HALF_MASK) == '0;
      end
      CAL_TRACK_GAIN: begin
        writable_o = ((wdata_i & ~TRACK_GAIN_MASK) == '0)
            && (track_gain_in.track_floor >= track_gain_in.track_init);
      end
      CAL_OG_GAIN: begin
        writable_o = ((wdata_i & ~OG_GAIN_MASK) == '0) && (og_gain_in.offset_shift != '0) &&
            (og_gain_in.gain_shift != '0);
      end
      CAL_ACQ_PASSES: writable_o = ((wdata_i & ~NIBBLE_MASK) == '0) && (wdata_i != '0);
      CAL_ACQ_SETTLED: writable_o = (wdata_i & ~BYTE_MASK) == '0;
      CAL_TRIM_THRESHOLD: begin
        writable_o = ((wdata_i & ~HALF_MASK) == '0) &&
            in_range(wdata_i, 32'(TRIM_THRESHOLD_MIN), 32'(TRIM_THRESHOLD_MAX));
      end
      CAL_LEARN_PERIOD: writable_o = ((wdata_i & ~BYTE_MASK) == '0) && (wdata_i != '0);
      CAL_LEARN_SHIFT: writable_o = (wdata_i & ~NIBBLE_MASK) == '0;
      CAL_WEIGHT, CAL_FILTER: writable_o = signed_half;
      default: writable_o = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q        <= CAL_NONE;
      lane_q       <= '0;
      coef_index_q <= '0;
      coef_mode_q  <= MODE_SINGLE;
    end else if (access_i) begin
      sel_q        <= sel_d;
      lane_q       <= addr_i[2+:LANE_W];
      coef_index_q <= coef_index_d;
      coef_mode_q  <= coef_mode_d;
    end
  end

  // REGISTERS
  cal_cfg_t        cfg_q;
  logic            ref_change_q;
  // verilator lint_off UNUSEDSIGNAL // reserved bits of the register views are zero by the write check
  est_ctrl_reg_t   est_ctrl_write;
  track_gain_reg_t track_gain_write;
  og_gain_reg_t    og_gain_write;
  // verilator lint_on UNUSEDSIGNAL

  assign est_ctrl_write = est_ctrl_reg_t'(write_data_i);
  assign track_gain_write = track_gain_reg_t'(write_data_i);
  assign og_gain_write = og_gain_reg_t'(write_data_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= CAL_CFG_RESET;
      ref_change_q <= 1'b0;
    end else begin
      ref_change_q <= write_i && (sel_q == CAL_EST_CTRL)
          && (est_ctrl_write.est_ref[LANE_W-1:0] != cfg_q.est_ref);
      if (write_i) begin
        case (sel_q)
          CAL_EST_CTRL: begin
            cfg_q.recursive  <= est_ctrl_write.recursive;
            cfg_q.beta_k     <= est_ctrl_write.beta_k;
            cfg_q.block_log2 <= est_ctrl_write.block_log2;
            cfg_q.est_ref    <= est_ctrl_write.est_ref[LANE_W-1:0];
            cfg_q.enable     <= est_ctrl_write.enable;
          end
          CAL_EST_WINDOW:     cfg_q.window_log2 <= write_data_i[4:0];
          CAL_EST_SIGMA2:     cfg_q.sigma2 <= write_data_i;
          CAL_QUAL_BW_LO:     cfg_q.bw_lo <= write_data_i[15:0];
          CAL_QUAL_BW_HI:     cfg_q.bw_hi <= write_data_i[15:0];
          CAL_QUAL_LAG:       cfg_q.lag <= write_data_i[15:0];
          CAL_QUAL_POWER:     cfg_q.power <= write_data_i;
          CAL_QUAL_CLIP:      cfg_q.clip <= write_data_i[15:0];
          CAL_QUAL_VAR:       cfg_q.var_min <= write_data_i[15:0];
          CAL_QUAL_SPREAD:    cfg_q.spread <= write_data_i[15:0];
          CAL_TRACK_GAIN: begin
            cfg_q.track_init  <= track_gain_write.track_init;
            cfg_q.track_floor <= track_gain_write.track_floor;
          end
          CAL_OG_GAIN: begin
            cfg_q.offset_shift <= og_gain_write.offset_shift;
            cfg_q.gain_shift   <= og_gain_write.gain_shift;
            cfg_q.og_ramp      <= og_gain_write.og_ramp;
          end
          CAL_ACQ_PASSES:     cfg_q.acq_passes <= write_data_i[3:0];
          CAL_ACQ_SETTLED:    cfg_q.acq_settled <= write_data_i[7:0];
          CAL_TRIM_THRESHOLD: cfg_q.trim_threshold <= write_data_i[15:0];
          CAL_LEARN_PERIOD:   cfg_q.learn_period <= write_data_i[7:0];
          CAL_LEARN_SHIFT:    cfg_q.learn_shift <= write_data_i[3:0];
          CAL_WEIGHT: begin
            cfg_q.weight[coef_mode_q][coef_index_q] <= track_coef_t'(write_data_i[TRACK_COEF_W-1:0]);
          end
          CAL_FILTER: begin
            cfg_q.filter[coef_mode_q][coef_index_q[1:0]] <=
                track_coef_t'(write_data_i[TRACK_COEF_W-1:0]);
          end
          // verilator coverage_off
          default:            ;  // only writable registers reach this case
          // verilator coverage_on
        endcase
      end
    end
  end

  assign cfg_o = cfg_q;
  assign ref_change_o = ref_change_q;

  // READ MUX
  est_ctrl_reg_t   est_ctrl_word;
  track_gain_reg_t track_gain_word;
  og_gain_reg_t    og_gain_word;
  est_status_reg_t est_status_word;
  logic [APB_DW-1:0] qual_status_word;
  logic [APB_DW-1:0] qual_count_word;

  always_comb begin
    est_ctrl_word = '0;
    est_ctrl_word.recursive = cfg_q.recursive;
    est_ctrl_word.beta_k = cfg_q.beta_k;
    est_ctrl_word.block_log2 = cfg_q.block_log2;
    est_ctrl_word.est_ref = 5'(cfg_q.est_ref);
    est_ctrl_word.enable = cfg_q.enable;

    track_gain_word = '0;
    track_gain_word.track_init = cfg_q.track_init;
    track_gain_word.track_floor = cfg_q.track_floor;

    og_gain_word = '0;
    og_gain_word.offset_shift = cfg_q.offset_shift;
    og_gain_word.gain_shift = cfg_q.gain_shift;
    og_gain_word.og_ramp = cfg_q.og_ramp;

    est_status_word = '0;
    est_status_word.state_group0 = cal_status_i.state[0];
    est_status_word.state_group1 = cal_status_i.state[1];
    est_status_word.passes_group0 = cal_status_i.passes[0];
    est_status_word.passes_group1 = cal_status_i.passes[1];
    est_status_word.committed_valid = committed_valid_i;
    est_status_word.clamps = cal_status_i.clamps;

    qual_status_word = {
      16'd0,
      qual_status_i.qualified[1],
      qual_status_i.reasons[1],
      qual_status_i.qualified[0],
      qual_status_i.reasons[0]
    };
    qual_count_word = {qual_status_i.count[1], qual_status_i.count[0]};
  end

  // Signed fields are widened through their signed types, so they read back sign extended.
  always_comb begin
    case (sel_q)
      CAL_EST_CTRL:       read_data_o = est_ctrl_word;
      CAL_EST_WINDOW:     read_data_o = APB_DW'(cfg_q.window_log2);
      CAL_EST_SIGMA2:     read_data_o = cfg_q.sigma2;
      CAL_QUAL_BW_LO:     read_data_o = APB_DW'(cfg_q.bw_lo);
      CAL_QUAL_BW_HI:     read_data_o = APB_DW'(cfg_q.bw_hi);
      CAL_QUAL_LAG:       read_data_o = APB_DW'(cfg_q.lag);
      CAL_QUAL_POWER:     read_data_o = cfg_q.power;
      CAL_QUAL_CLIP:      read_data_o = APB_DW'(cfg_q.clip);
      CAL_QUAL_VAR:       read_data_o = APB_DW'(cfg_q.var_min);
      CAL_QUAL_SPREAD:    read_data_o = APB_DW'(cfg_q.spread);
      CAL_QUAL_STATUS:    read_data_o = qual_status_word;
      CAL_QUAL_COUNT:     read_data_o = qual_count_word;
      CAL_TRACK_GAIN:     read_data_o = track_gain_word;
      CAL_OG_GAIN:        read_data_o = og_gain_word;
      CAL_ACQ_PASSES:     read_data_o = APB_DW'(cfg_q.acq_passes);
      CAL_ACQ_SETTLED:    read_data_o = APB_DW'(cfg_q.acq_settled);
      CAL_TRIM_THRESHOLD: read_data_o = APB_DW'(cfg_q.trim_threshold);
      CAL_LEARN_PERIOD:   read_data_o = APB_DW'(cfg_q.learn_period);
      CAL_LEARN_SHIFT:    read_data_o = APB_DW'(cfg_q.learn_shift);
      CAL_EST_STATUS:     read_data_o = est_status_word;
      CAL_OG_COUNT:       read_data_o = {cal_status_i.og_count[1], cal_status_i.og_count[0]};
      CAL_ACQ_EST:        read_data_o = APB_DW'(cal_status_i.acq_est[lane_q]);
      CAL_WEIGHT:         read_data_o = APB_DW'(cfg_q.weight[coef_mode_q][coef_index_q]);
      CAL_FILTER:         read_data_o = APB_DW'(cfg_q.filter[coef_mode_q][coef_index_q[1:0]]);
      default:            read_data_o = '0;
    endcase
  end

  // The loss and status pulses go to the interrupt flags, and the variances to the snapshot.
  logic unused_status;
  assign unused_status = ^{qual_status_i.loss, qual_status_i.variance, cal_status_i.est_range,
                           cal_status_i.rail, cal_status_i.acq_done};

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_CSR_CAL_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `TIC_CSR_CAL_ASSERT(a_write_decoded, write_i |-> sel_q != CAL_NONE)
  `TIC_CSR_CAL_ASSERT(a_ref_change_after_write, ref_change_q |-> $past(write_i))
  `TIC_CSR_CAL_ASSERT(
      a_window_in_range,
      (32'(cfg_q.window_log2) >= WINDOW_LOG2_MIN) && (32'(cfg_q.window_log2) <= WINDOW_LOG2_MAX))
  `TIC_CSR_CAL_ASSERT(a_beta_in_range,
                      (32'(cfg_q.beta_k) >= BETA_K_MIN) && (32'(cfg_q.beta_k) <= BETA_K_MAX))
  `TIC_CSR_CAL_ASSERT(
      a_block_in_range,
      (32'(cfg_q.block_log2) >= BLOCK_LOG2_MIN) && (32'(cfg_q.block_log2) <= BLOCK_LOG2_MAX))
  `TIC_CSR_CAL_ASSERT(a_track_floor_order, cfg_q.track_floor >= cfg_q.track_init)
  `TIC_CSR_CAL_ASSERT(a_counts_nonzero, (cfg_q.acq_passes != '0) && (cfg_q.learn_period != '0))
  `TIC_CSR_CAL_ASSERT(a_og_shifts_nonzero, (cfg_q.offset_shift != '0) && (cfg_q.gain_shift != '0))
  `TIC_CSR_CAL_ASSERT(
      a_threshold_in_range,
      (cfg_q.trim_threshold >= TRIM_THRESHOLD_MIN) && (cfg_q.trim_threshold <= TRIM_THRESHOLD_MAX))
  `TIC_CSR_CAL_ASSERT(a_cfg_known, !$isunknown(cfg_q))

  `undef TIC_CSR_CAL_ASSERT
`endif

endmodule
