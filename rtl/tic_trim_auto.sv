// Channels, codes and bases of an automatic trim event from an acquisition or tracking request.
module tic_trim_auto
  import tic_pkg::*;
(
    input  auto_event_t             auto_event_i,
    input  mode_e                   mode_i,        // running mode
    input  skew_t       [LANES-1:0] skew_i,        // running working set
    input  trim_code_t  [LANES-1:0] code_i,        // running codes
    output logic                    request_o,     // an event to accept or drop
    output logic        [LANES-1:0] mask_o,        // channels the event moves or rewrites
    output trim_code_t  [LANES-1:0] code_o,        // codes after the event
    output event_base_t [LANES-1:0] base_o,        // d' before the code step is taken off
    output trim_delta_t [LANES-1:0] delta_o,       // code step
    output logic        [LANES-1:0] up_o,          // tracking step direction
    output logic                    rail_o         // a tracking step stopped at a rail
);

  localparam int unsigned ABS_W = SKEW_W + 1;

  logic      [LANES-1:0] in_group;
  logic      [LANES-1:0] is_ref;
  logic      [LANES-1:0] candidate;
  logic      [LANES-1:0] at_rail;
  logic      [LANES-1:0] track_move;
  logic      [ABS_W-1:0] magnitude  [LANES];
  lane_idx_t             ref_offset;
  logic                  group_of   [LANES];

  // REFERENCE OF EACH GROUP
  // ref is EST_REF modulo K, so the dual mode drops the top index bit.
  always_comb begin
    ref_offset = auto_event_i.est_ref;
    if (mode_i == MODE_DUAL) begin
      ref_offset[LANE_W-1] = 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      group_of[l] = mode_i == MODE_DUAL && l >= HALF_LANES;
      in_group[l] = auto_event_i.groups[group_of[l]];
      if (mode_i == MODE_DUAL) begin
        is_ref[l] = lane_idx_t'(l) == {group_of[l], ref_offset[LANE_W-2:0]};
      end else begin
        is_ref[l] = lane_idx_t'(l) == ref_offset;
      end
    end
  end

  // TRACKING CHECK
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      magnitude[l] = skew_i[l][SKEW_W-1] ? -$signed({skew_i[l][SKEW_W-1], skew_i[l]}) :
          ABS_W'(skew_i[l]);
      up_o[l] = !skew_i[l][SKEW_W-1];
      candidate[l] = in_group[l] && !is_ref[l] && magnitude[l] > ABS_W'(auto_event_i.threshold);
      at_rail[l] = candidate[l] && (up_o[l] ? code_i[l] == TRIM_MAX : code_i[l] == '0);
      track_move[l] = candidate[l] && !at_rail[l];
    end
  end

  // EVENT
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (auto_event_i.acquire) begin
        mask_o[l] = in_group[l] && !is_ref[l];
        code_o[l] = mask_o[l] ? auto_event_i.code[l] : code_i[l];
        base_o[l] = auto_event_i.base[l];
      end else begin
        mask_o[l] = track_move[l];
        if (!track_move[l]) begin
          code_o[l] = code_i[l];
        end else if (up_o[l]) begin
          code_o[l] = code_i[l] + 1'b1;
        end else begin
          code_o[l] = code_i[l] - 1'b1;
        end
        base_o[l] = event_base_t'(skew_i[l]);
      end
      delta_o[l] = $signed({1'b0, code_o[l]}) - $signed({1'b0, code_i[l]});
    end
  end

  // Acceptance and learning fields of the request are used by the caller.
  logic unused_request;
  assign unused_request = ^{
      auto_event_i.gen,
      auto_event_i.enable,
      auto_event_i.learn,
      auto_event_i.learn_groups,
      auto_event_i.learn_period,
      auto_event_i.learn_shift
  };

  assign request_o = auto_event_i.acquire || (auto_event_i.track && track_move != '0);
  assign rail_o = auto_event_i.track && !auto_event_i.acquire && at_rail != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      assert (!request_o || !is_ref[l] || !in_group[l] || code_o[l] == code_i[l])
      else $error("reference channel %0d moves in an automatic event", l);
      assert (!request_o || auto_event_i.acquire || delta_o[l] inside {-1, 0, 1})
      else $error("tracking step of channel %0d is not one code", l);
    end
  end
`endif

endmodule
