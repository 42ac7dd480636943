// Gain schedules and fraction bits of the offset, gain and skew loops in every mode's context.
module tic_loop_gains
  import tic_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic read_point_i,
    input mode_e mode_i,  // running mode
    // The window's configuration also holds the registers of other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [GROUPS-1:0] loops_i,  // loops run, at the read point
    input logic [GROUPS-1:0] track_i,  // tracker runs
    input logic [GROUPS-1:0] track_start_i,  // the group enters TRACK
    input logic cal_take_i,
    input logic write_valid_i,
    input coef_field_e write_field_i,
    input lane_idx_t write_lane_i,
    input mode_e write_mode_i,
    input og_frac_t [LANES-1:0] offset_frac_i,
    input og_frac_t [LANES-1:0] gain_frac_i,
    input logic [GROUPS-1:0] gain_kept_i,
    input logic [LANES-1:0][TRACK_FRAC-1:0] track_frac_i,
    output og_run_t og_run_o,
    output logic [GROUPS-1:0][4:0] track_shift_o,
    output logic [GROUPS-1:0] track_settled_o,  // the shift is TRACK_FLOOR
    output logic [LANES-1:0][TRACK_FRAC-1:0] track_frac_o,
    output count_t [GROUPS-1:0] og_count_o
);

  localparam int unsigned TRACK_COUNT_W = 16;

  typedef logic [TRACK_COUNT_W-1:0] track_count_t;

  count_t [MODES-1:0][GROUPS-1:0] og_count_q;  // offset and gain loop runs
  og_frac_t [MODES-1:0][LANES-1:0] offset_frac_q;
  og_frac_t [MODES-1:0][LANES-1:0] gain_frac_q;
  track_count_t [MODES-1:0][GROUPS-1:0] track_count_q;
  logic [MODES-1:0][LANES-1:0][TRACK_FRAC-1:0] track_frac_q;
  logic [4:0] track_prior_q;  // j, the windows of one acquisition block as a power of two

  og_shift_t [GROUPS-1:0] offset_shift;
  og_shift_t [GROUPS-1:0] gain_shift;
  og_scale_t [GROUPS-1:0] offset_scale;
  og_scale_t [GROUPS-1:0] gain_scale;

  // Halvings l = bitlen(n + 1) - 1 of a loop count n
  function automatic logic [4:0] og_halvings(input count_t count);
    logic [COUNT_W:0] next;
    logic [4:0] halvings;
    next = {1'b0, count} + 1'b1;
    halvings = '0;
    for (int b = 1; b <= COUNT_W; b++) begin
      if (next[b]) begin
        halvings = 5'(b);
      end
    end
    return halvings;
  endfunction

  // Loop shift max(shift, min(l, ramp))
  function automatic og_shift_t og_ramp_shift(input count_t count, input logic [3:0] shift,
                                              input logic [3:0] ramp);
    logic [4:0] halvings;
    logic [3:0] level;
    halvings = og_halvings(count);
    level = (halvings > {1'b0, ramp}) ? ramp : halvings[3:0];
    return OG_SHIFT_W'((level > shift) ? level : shift);
  endfunction

  // Loop scale 512 - F, F being the 8 bits of n + 1 below its leading one while shift <= l < ramp
  function automatic og_scale_t og_ramp_scale(input count_t count, input logic [3:0] shift,
                                              input logic [3:0] ramp);
    logic [COUNT_W:0] next;
    logic [4:0] halvings;
    logic [7:0] below;
    next = {1'b0, count} + 1'b1;
    halvings = og_halvings(count);
    below = 8'({next, 8'd0} >> halvings);
    if (halvings < {1'b0, shift} || halvings >= {1'b0, ramp}) begin
      below = '0;
    end
    return og_scale_t'(1 << OG_SCALE_LOG2) - og_scale_t'(below);
  endfunction

  // s = min(init + floor(log2(n + 2^j)), floor), j = max(b - w, 0)
  function automatic logic [4:0] track_gain_shift(input track_count_t count, input logic [4:0] init,
                                                  input logic [4:0] floor_shift,
                                                  input logic [4:0] prior);
    logic [TRACK_COUNT_W+1:0] next;
    logic [5:0] shift;
    next  = {2'b0, count} + ((TRACK_COUNT_W + 2)'(1) << prior);
    shift = {1'b0, init};
    for (int b = 1; b <= TRACK_COUNT_W + 1; b++) begin
      if (next >= (TRACK_COUNT_W + 2)'(1) << b) begin
        shift = {1'b0, init} + 6'(b);
      end
    end
    return (shift > {1'b0, floor_shift}) ? floor_shift : shift[4:0];
  endfunction

  // GAINS AT THE READ POINT
  // The ended window's registers are held from its end through its schedule, so j is taken a cycle
  // late and the read point starts from a register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_prior_q <= '0;
    end else begin
      track_prior_q <= (cfg_i.block_log2 > cfg_i.window_log2) ?
          cfg_i.block_log2 - cfg_i.window_log2 : '0;
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      offset_shift[g] = og_ramp_shift(og_count_q[mode_i][g], cfg_i.offset_shift, cfg_i.og_ramp);
      gain_shift[g] = og_ramp_shift(og_count_q[mode_i][g], cfg_i.gain_shift, cfg_i.og_ramp);
      offset_scale[g] = og_ramp_scale(og_count_q[mode_i][g], cfg_i.offset_shift, cfg_i.og_ramp);
      gain_scale[g] = og_ramp_scale(og_count_q[mode_i][g], cfg_i.gain_shift, cfg_i.og_ramp);
      track_shift_o[g] = track_gain_shift(track_count_q[mode_i][g], cfg_i.track_init,
                                          cfg_i.track_floor, track_prior_q);
      track_settled_o[g] = track_shift_o[g] == cfg_i.track_floor;
    end
  end

  always_comb begin
    og_run_o              = '0;
    og_run_o.run          = read_point_i && loops_i != '0;
    og_run_o.groups       = loops_i;
    og_run_o.mode         = mode_i;
    og_run_o.offset_shift = offset_shift;
    og_run_o.gain_shift   = gain_shift;
    og_run_o.offset_scale = offset_scale;
    og_run_o.gain_scale   = gain_scale;
    og_run_o.offset_frac  = offset_frac_q[mode_i];
    og_run_o.gain_frac    = gain_frac_q[mode_i];
  end

  assign track_frac_o = track_frac_q[mode_i];
  assign og_count_o   = og_count_q[mode_i];

  // COUNTS AND FRACTIONS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      og_count_q    <= '0;
      offset_frac_q <= '0;
      gain_frac_q   <= '0;
      track_count_q <= '0;
      track_frac_q  <= '0;
    end else begin
      if (read_point_i) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (loops_i[g] && og_count_q[mode_i][g] != '1) begin
            og_count_q[mode_i][g] <= og_count_q[mode_i][g] + 1'b1;
          end
          if (track_i[g] && track_count_q[mode_i][g] != '1) begin
            track_count_q[mode_i][g] <= track_count_q[mode_i][g] + 1'b1;
          end
        end
      end

      // Fractions go with their write-backs, even where the port drops them. When Pm was zero the
      // gain fractions stay as they are, so a calibration reset since the read point keeps them
      // cleared.
      if (write_valid_i) begin
        unique case (write_field_i)
          FIELD_OFFSET: offset_frac_q[write_mode_i][write_lane_i] <= offset_frac_i[write_lane_i];
          FIELD_GAIN: begin
            if (!gain_kept_i[lane_group(write_mode_i, int'(write_lane_i))]) begin
              gain_frac_q[write_mode_i][write_lane_i] <= gain_frac_i[write_lane_i];
            end
          end
          default: track_frac_q[write_mode_i][write_lane_i] <= track_frac_i[write_lane_i];
        endcase
      end

      for (int g = 0; g < GROUPS; g++) begin
        if (track_start_i[g]) begin
          track_count_q[mode_i][g] <= '0;
        end
      end

      // A calibration reset starts the running mode over.
      if (cal_take_i) begin
        og_count_q[mode_i]    <= '0;
        offset_frac_q[mode_i] <= '0;
        gain_frac_q[mode_i]   <= '0;
        track_count_q[mode_i] <= '0;
        track_frac_q[mode_i]  <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_LOOP_GAINS_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `TIC_LOOP_GAINS_ASSERT(a_tracker_runs_loops, (track_i & ~loops_i) == '0)
  `TIC_LOOP_GAINS_ASSERT(a_write_known, !$isunknown({write_valid_i, read_point_i, cal_take_i}))

  `undef TIC_LOOP_GAINS_ASSERT
`endif

endmodule
