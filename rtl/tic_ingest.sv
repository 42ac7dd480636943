// Converter interface: input registers, clip flags, commit tag, lane map and interface checkers.
module tic_ingest
  import tic_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    input  adc_t           [LANES-1:0] in_sample_i,
    input  logic           [LANES-1:0] in_ovr_i,
    input  logic                       frame_sync_i,
    output logic                       slot_valid_o,
    output logic                       slot_sync_o,
    input  frame_ctrl_t                slot_ctrl_i,
    input  ingest_cfg_t                cfg_i,
    output ingest_status_t             status_o,
    output ingest_frame_t              frame_o
);

`ifndef SYNTHESIS
  `define TIC_INGEST_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  // Saturating event count. The clear is applied first, so an event in the clear cycle still counts.
  function automatic count_t count_next(input count_t count, input logic clear, input logic hit);
    count_t base;
    base = clear ? '0 : count;
    return (hit && base != '1) ? base + count_t'(1) : base;
  endfunction

  // PRBS12 step, x^12 + x^6 + x^4 + x + 1 shifted in at the LSB
  function automatic adc_t prbs_next(input adc_t prev);
    return {prev[ADC_W-2:0], prev[11] ^ prev[5] ^ prev[3] ^ prev[0]};
  endfunction

  // STAGE 1: INPUT REGISTERS
  logic             in_valid_q;
  logic             in_sync_q;
  adc_t [LANES-1:0] in_sample_q;
  logic [LANES-1:0] in_ovr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_sync_q  <= 1'b0;
    end else begin
      in_valid_q <= in_valid_i;
      in_sync_q  <= frame_sync_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_sample_q <= in_sample_i;
    in_ovr_q    <= in_ovr_i;
  end

  assign slot_valid_o = in_valid_q;
  assign slot_sync_o  = in_sync_q;

  // STAGE 2: CLIP FLAGS AND INVALID SLOTS
  logic             phys_valid_q;
  logic             phys_sync_q;
  adc_t [LANES-1:0] phys_sample_d;
  adc_t [LANES-1:0] phys_sample_q;
  logic [LANES-1:0] phys_clip_d;
  logic [LANES-1:0] phys_clip_q;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      if (in_valid_q) begin
        phys_sample_d[p] = in_sample_q[p];
        phys_clip_d[p]   = in_ovr_q[p] || in_sample_q[p] == ADC_MIN || in_sample_q[p] == ADC_MAX;
      end else begin
        phys_sample_d[p] = '0;
        phys_clip_d[p]   = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phys_valid_q <= 1'b0;
      phys_sync_q  <= 1'b0;
    end else begin
      phys_valid_q <= in_valid_q;
      phys_sync_q  <= in_sync_q;
    end
  end

  always_ff @(posedge clk_i) begin
    phys_sample_q <= phys_sample_d;
    phys_clip_q   <= phys_clip_d;
  end

  // TEST-PATTERN CHECKER
  // Stage 1 holds x[n] while stage 2 still holds x[n-1], so the prediction needs no register of
  // its own.
  logic               pattern_check;
  adc_t   [LANES-1:0] pattern_expect;
  logic   [LANES-1:0] pattern_hit_d;
  logic   [LANES-1:0] pattern_hit_q;
  logic   [LANES-1:0] pattern_err_q;
  count_t [LANES-1:0] pattern_count_q;

  assign pattern_check = in_valid_q && phys_valid_q &&
      (cfg_i.pattern == PATTERN_RAMP || cfg_i.pattern == PATTERN_PRBS);

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      if (cfg_i.pattern == PATTERN_PRBS) begin
        pattern_expect[p] = prbs_next(phys_sample_q[p]);
      end else begin
        pattern_expect[p] = phys_sample_q[p] + adc_t'(1);
      end
      pattern_hit_d[p] = pattern_check && in_sample_q[p] != pattern_expect[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_hit_q   <= '0;
      pattern_err_q   <= '0;
      pattern_count_q <= '0;
    end else begin
      pattern_hit_q <= pattern_hit_d;
      for (int p = 0; p < LANES; p++) begin
        pattern_err_q[p] <= pattern_hit_q[p] || (pattern_err_q[p] && !cfg_i.pattern_clear[p]);
        pattern_count_q[p] <= count_next(
            pattern_count_q[p], cfg_i.pattern_clear[p], pattern_hit_q[p]
        );
      end
    end
  end

  // STAGE 3: COMMIT TAG AND MAP SELECT
  // The map is picked up with the slot's own mode. Only the map of a mode that is not running can
  // be written, so it stays put while the slot crosses the last stage.
  frame_meta_t             map_meta_q;
  lane_map_t               map_select_q;
  adc_t        [LANES-1:0] map_sample_q;
  logic        [LANES-1:0] map_clip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_meta_q <= '0;
    end else begin
      map_meta_q.valid <= phys_valid_q;
      map_meta_q.sync  <= phys_sync_q;
      map_meta_q.ctrl  <= slot_ctrl_i;
    end
  end

  always_ff @(posedge clk_i) begin
    map_select_q <= cfg_i.lane_map[slot_ctrl_i.mode];
    map_sample_q <= phys_sample_q;
    map_clip_q   <= phys_clip_q;
  end

  // STAGE 4: LANE MAP CROSSBAR
  // Every index of the lane map names a lane only when the lane count is a power of two.
  if (LANES != (1 << LANE_W)) begin : g_lane_map_range
    $error("LANES must be a power of two");
  end

  frame_meta_t             frame_meta_q;
  adc_t        [LANES-1:0] frame_sample_d;
  adc_t        [LANES-1:0] frame_sample_q;
  logic        [LANES-1:0] frame_clip_d;
  logic        [LANES-1:0] frame_clip_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      frame_sample_d[l] = map_sample_q[map_select_q[l]];
      frame_clip_d[l]   = map_clip_q[map_select_q[l]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_meta_q <= '0;
    end else begin
      frame_meta_q <= map_meta_q;
    end
  end

  always_ff @(posedge clk_i) begin
    frame_sample_q <= frame_sample_d;
    frame_clip_q   <= frame_clip_d;
  end

  assign frame_o.meta   = frame_meta_q;
  assign frame_o.clip   = frame_clip_q;
  assign frame_o.sample = frame_sample_q;

  // OVERRANGE COUNTERS
  logic   [LANES-1:0] ovr_hit;
  logic   [LANES-1:0] ovr_sticky_q;
  count_t [LANES-1:0] ovr_count_q;

  assign ovr_hit = frame_meta_q.valid ? frame_clip_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_sticky_q <= '0;
      ovr_count_q  <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        ovr_sticky_q[l] <= ovr_hit[l] || (ovr_sticky_q[l] && !cfg_i.ovr_clear[l]);
        ovr_count_q[l]  <= count_next(ovr_count_q[l], cfg_i.ovr_clear[l], ovr_hit[l]);
      end
    end
  end

  // STATUS
  assign status_o.pattern_err   = pattern_err_q;
  assign status_o.ovr_sticky    = ovr_sticky_q;
  assign status_o.pattern_count = pattern_count_q;
  assign status_o.ovr_count     = ovr_count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LANES-1:0] map_cover;

  always_comb begin
    map_cover = '0;
    for (int l = 0; l < LANES; l++) begin
      map_cover[map_select_q[l]] = 1'b1;
    end
  end

  `TIC_INGEST_ASSERT(a_in_valid_known, !$isunknown(in_valid_i))
  `TIC_INGEST_ASSERT(a_frame_sync_known, !$isunknown(frame_sync_i))
  `TIC_INGEST_ASSERT(a_slot_ctrl_known, !$isunknown(slot_ctrl_i))
  `TIC_INGEST_ASSERT(a_meta_known, !$isunknown(frame_meta_q))
  `TIC_INGEST_ASSERT(a_pattern_legal,
                     cfg_i.pattern inside {PATTERN_OFF, PATTERN_RAMP, PATTERN_PRBS})
  `TIC_INGEST_ASSERT(a_map_permutation, map_meta_q.valid |-> &map_cover)
  `TIC_INGEST_ASSERT(a_valid_latency, ##3 frame_meta_q.valid == $past(slot_valid_o, 3))
  `TIC_INGEST_ASSERT(a_ctrl_tag, frame_meta_q.valid |-> frame_meta_q.ctrl == $past(slot_ctrl_i, 2))

  for (genvar i = 0; i < LANES; i++) begin : g_count_assert
    `TIC_INGEST_ASSERT(a_pattern_sticky, pattern_err_q[i] == (pattern_count_q[i] != '0))
    `TIC_INGEST_ASSERT(a_ovr_sticky, ovr_sticky_q[i] == (ovr_count_q[i] != '0))
    `TIC_INGEST_ASSERT(a_pattern_count_monotonic,
                       !cfg_i.pattern_clear[i] |=> pattern_count_q[i] >= $past(pattern_count_q[i]))
    `TIC_INGEST_ASSERT(a_ovr_count_monotonic,
                       !cfg_i.ovr_clear[i] |=> ovr_count_q[i] >= $past(ovr_count_q[i]))
  end

  `undef TIC_INGEST_ASSERT
`endif

endmodule
