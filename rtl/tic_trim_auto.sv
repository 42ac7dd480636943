// Channels, codes and bases of an automatic trim event from an acquisition or tracking request.
module tic_trim_auto
  import tic_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  auto_event_t             auto_event_i,
    input  mode_e                   mode_next_i,   // running mode after this slot
    input  skew_t       [LANES-1:0] skew_next_i,   // its working set after this slot
    input  trim_code_t  [LANES-1:0] code_next_i,   // its codes after this slot
    output logic                    request_o,     // an event to accept or drop
    output logic        [LANES-1:0] mask_o,        // channels the event moves or rewrites
    output trim_code_t  [LANES-1:0] code_o,        // codes after the event
    output event_base_t [LANES-1:0] base_o,        // d' before the code step is taken off
    output trim_delta_t [LANES-1:0] delta_o,       // code step
    output logic        [LANES-1:0] up_o,          // tracking step direction
    output logic                    rail_o         // a tracking step stopped at a rail
);

`ifndef SYNTHESIS
  `define TIC_TRIM_AUTO_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  typedef logic [SKEW_W-1:0] size_t;

  logic      [LANES-1:0] in_group;
  logic      [LANES-1:0] is_ref;
  size_t     [LANES-1:0] size_less_one;  // abs(d) - 1 when d < 0, d otherwise
  logic      [LANES-1:0] beyond;  // abs(d) above the threshold
  logic      [LANES-1:0] candidate;
  logic      [LANES-1:0] at_rail;
  logic      [LANES-1:0] track_move;
  lane_idx_t             ref_offset;

  // REFERENCE OF EACH GROUP
  // ref is EST_REF modulo K, so the dual mode drops the top index bit.
  always_comb begin
    ref_offset = auto_event_i.est_ref;
    if (mode_next_i == MODE_DUAL) begin
      ref_offset[LANE_W-1] = 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      in_group[l] = auto_event_i.groups[lane_group(mode_next_i, l)];
      if (mode_next_i == MODE_DUAL) begin
        is_ref[l] = lane_idx_t'(l) == {lane_group(mode_next_i, l), ref_offset[LANE_W-2:0]};
      end else begin
        is_ref[l] = lane_idx_t'(l) == ref_offset;
      end
    end
  end

  // TRACKING CHECK
  // A negative d is inverted rather than negated, and abs(d) > threshold becomes ~d >= threshold,
  // so one comparator and no adder sits between the working set and the request.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      up_o[l] = !skew_next_i[l][SKEW_W-1];
      size_less_one[l] = up_o[l] ? size_t'(skew_next_i[l]) : ~size_t'(skew_next_i[l]);
      if (up_o[l]) begin
        beyond[l] = size_less_one[l] > auto_event_i.threshold;
      end else begin
        beyond[l] = size_less_one[l] >= auto_event_i.threshold;
      end
      candidate[l] = in_group[l] && !is_ref[l] && beyond[l];
      at_rail[l] = candidate[l] && (up_o[l] ? code_next_i[l] == TRIM_MAX : code_next_i[l] == '0);
      track_move[l] = candidate[l] && !at_rail[l];
    end
  end

  // EVENT
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (auto_event_i.acquire) begin
        mask_o[l] = in_group[l] && !is_ref[l];
        code_o[l] = mask_o[l] ? auto_event_i.code[l] : code_next_i[l];
        base_o[l] = auto_event_i.base[l];
      end else begin
        mask_o[l] = track_move[l];
        if (!track_move[l]) begin
          code_o[l] = code_next_i[l];
        end else if (up_o[l]) begin
          code_o[l] = code_next_i[l] + 1'b1;
        end else begin
          code_o[l] = code_next_i[l] - 1'b1;
        end
        base_o[l] = event_base_t'(skew_next_i[l]);
      end
      delta_o[l] = $signed({1'b0, code_o[l]}) - $signed({1'b0, code_next_i[l]});
    end
  end

  // Acceptance and learning fields of the request are used by the caller.
  logic unused_request;
  assign unused_request = ^{
      auto_event_i.gen,
      auto_event_i.enable,
      auto_event_i.learn,
      auto_event_i.learn_groups,
      auto_event_i.learn_settled,
      auto_event_i.learn_period,
      auto_event_i.learn_shift
  };

  assign request_o = auto_event_i.acquire || (auto_event_i.track && track_move != '0);
  assign rail_o = auto_event_i.track && !auto_event_i.acquire && at_rail != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned COMPARE_W = SKEW_W + 1;

  typedef logic signed [COMPARE_W-1:0] compare_t;

  function automatic logic [COMPARE_W-1:0] magnitude_of(input skew_t skew);
    compare_t wide;
    wide = compare_t'(skew);
    return wide < 0 ? -wide : wide;
  endfunction

  logic [LANES-1:0][COMPARE_W-1:0] magnitude;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      magnitude[l] = magnitude_of(skew_next_i[l]);
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_assert
    `TIC_TRIM_AUTO_ASSERT(a_beyond_threshold,
                          beyond[l] == (magnitude[l] > COMPARE_W'(auto_event_i.threshold)))

    `TIC_TRIM_AUTO_ASSERT(a_reference_kept,
                          request_o && is_ref[l] |-> !mask_o[l] && code_o[l] == code_next_i[l])

    `TIC_TRIM_AUTO_ASSERT(a_tracking_one_code,
                          request_o && !auto_event_i.acquire |-> delta_o[l] inside {-1, 0, 1})
  end

  `undef TIC_TRIM_AUTO_ASSERT
`endif

endmodule
