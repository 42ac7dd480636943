// Channels, codes and bases of an automatic trim event from an acquisition or tracking request.
module tic_trim_auto
  import tic_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  auto_event_t             auto_event_i,
    input  mode_e                   mode_i,        // running mode
    input  skew_t       [LANES-1:0] skew_i,        // running working set
    input  skew_t       [LANES-1:0] skew_next_i,   // running working set after this slot
    input  trim_code_t  [LANES-1:0] code_i,        // running codes
    input  mode_e                   mode_next_i,   // running mode after this slot
    input  trim_code_t  [LANES-1:0] code_next_i,   // its codes after this slot
    output logic                    request_o,     // an event to accept or drop
    output logic        [LANES-1:0] mask_o,        // channels the event moves or rewrites
    output trim_code_t  [LANES-1:0] code_o,        // codes after the event
    output event_base_t [LANES-1:0] base_o,        // d' before the code step is taken off
    output trim_delta_t [LANES-1:0] delta_o,       // code step
    output logic        [LANES-1:0] up_o,          // tracking step direction
    output logic                    rail_o         // a tracking step stopped at a rail
);

  localparam int unsigned ABS_W = SKEW_W + 1;

  logic      [LANES-1:0]            in_group;
  logic      [LANES-1:0]            is_ref;
  logic      [LANES-1:0]            candidate;
  logic      [LANES-1:0]            at_rail;
  logic      [LANES-1:0]            track_move;
  logic      [LANES-1:0][ABS_W-1:0] magnitude_q;  // abs(d) of skew_i
  logic      [LANES-1:0]            top_q;  // code_i at 127
  logic      [LANES-1:0]            bottom_q;  // code_i at 0
  mode_e                            mode_q;  // mode_i
  lane_idx_t                        ref_offset;
  logic      [LANES-1:0]            group_of;

  // REFERENCE OF EACH GROUP
  // ref is EST_REF modulo K, so the dual mode drops the top index bit.
  always_comb begin
    ref_offset = auto_event_i.est_ref;
    if (mode_q == MODE_DUAL) begin
      ref_offset[LANE_W-1] = 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      group_of[l] = mode_q == MODE_DUAL && l >= HALF_LANES;
      in_group[l] = auto_event_i.groups[group_of[l]];
      if (mode_q == MODE_DUAL) begin
        is_ref[l] = lane_idx_t'(l) == {group_of[l], ref_offset[LANE_W-2:0]};
      end else begin
        is_ref[l] = lane_idx_t'(l) == ref_offset;
      end
    end
  end

  function automatic logic [ABS_W-1:0] magnitude_of(input skew_t skew);
    logic signed [ABS_W-1:0] wide;
    wide = ABS_W'(skew);
    return wide < 0 ? -wide : wide;
  endfunction

  // MAGNITUDES AND RAILS
  // The state after this slot is the one a request in the next cycle is judged on, so magnitudes,
  // rails and the mode are formed a cycle ahead and the acceptance starts from flops with a small
  // fanout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      magnitude_q <= '0;
      top_q       <= '0;
      bottom_q    <= '0;
      mode_q      <= MODE_SINGLE;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        magnitude_q[l] <= magnitude_of(skew_next_i[l]);
        top_q[l]       <= code_next_i[l] == TRIM_MAX;
        bottom_q[l]    <= code_next_i[l] == '0;
      end
      mode_q <= mode_next_i;
    end
  end

  // TRACKING CHECK
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      up_o[l] = !skew_i[l][SKEW_W-1];
      candidate[l] = in_group[l] && !is_ref[l] && magnitude_q[l] > ABS_W'(auto_event_i.threshold);
      at_rail[l] = candidate[l] && (up_o[l] ? top_q[l] : bottom_q[l]);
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
  for (genvar l = 0; l < LANES; l++) begin : g_lane_assert
    a_magnitude_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) magnitude_q[l] == magnitude_of(
        skew_i[l]
    ));

    a_rails_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      top_q[l] == (code_i[l] == TRIM_MAX) && bottom_q[l] == (code_i[l] == '0));
  end

  a_mode_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_q == mode_i);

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
