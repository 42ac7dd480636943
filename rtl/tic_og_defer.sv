// Late offset and gain loop runs, which take a window only once the windows around it have run.
module tic_og_defer
  import tic_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    decide_i,   // in the cycle before edge E + CAL_DECIDE
    input  logic    restart_i,  // restart slot at the tap
    input  og_run_t run_i,
    input  og_win_t held_i,     // window ending on slot E
    input  og_win_t prev_i,     // the window decided before it
    output og_run_t run_o,
    output og_win_t sums_o
);

`ifndef SYNTHESIS
  `define TIC_OG_DEFER_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam og_shift_t LATE_SHIFT = og_shift_t'(4);  // loop gains of 2^-4 and below

  // WAITING WINDOWS
  // A window waits when its loops ran late and did not take it. The next decision's run takes it
  // only if that window and the one before it ran too, with no restart after the earlier one. The
  // window after guards the start of a failing input, the window before its end.
  logic  [GROUPS-1:0] late;
  logic  [GROUPS-1:0] take_previous;
  logic  [GROUPS-1:0] held_ran_q;  // the held window ran
  logic  [GROUPS-1:0] held_waits_q;  // the held window ran late
  logic  [GROUPS-1:0] previous_ran_q;  // the previous window ran, no restart since
  logic  [GROUPS-1:0] previous_waits_q;  // the previous window waits for this decision's run
  logic               restart_seen_q;
  logic  [GROUPS-1:0] select_q;
  mode_e              mode_q;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      late[group] = run_i.offset_shift[group] >= LATE_SHIFT &&
          run_i.gain_shift[group] >= LATE_SHIFT;
    end
  end

  assign take_previous = late & previous_waits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_ran_q       <= '0;
      held_waits_q     <= '0;
      previous_ran_q   <= '0;
      previous_waits_q <= '0;
      restart_seen_q   <= 1'b0;
      select_q         <= '0;
      mode_q           <= MODE_SINGLE;
    end else begin
      if (decide_i) begin
        previous_ran_q   <= restart_seen_q ? '0 : held_ran_q;
        previous_waits_q <= restart_seen_q ? '0 : held_waits_q & previous_ran_q;
        held_ran_q       <= '0;
        held_waits_q     <= '0;
      end else if (run_i.run) begin
        held_ran_q   <= run_i.groups;
        held_waits_q <= run_i.groups & late;
      end

      // A restart on the slot after a decided window drops that window and the next one.
      if (restart_i) begin
        restart_seen_q <= 1'b1;
      end else if (decide_i) begin
        restart_seen_q <= 1'b0;
      end

      if (run_i.run) begin
        select_q <= take_previous;
        mode_q   <= run_i.mode;
      end
    end
  end

  // RUN
  // A late group without a waiting window leaves its working set as it is.
  always_comb begin
    run_o = run_i;
    run_o.groups = run_i.groups & (~late | previous_waits_q);
  end

  // SUMS
  // The loop reads the counts in the run cycle and the lanes in the cycles after it.
  logic  [GROUPS-1:0] select;
  mode_e              select_mode;

  assign select      = run_i.run ? take_previous : select_q;
  assign select_mode = run_i.run ? run_i.mode : mode_q;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      sums_o.count[group] = select[group] ? prev_i.count[group] : held_i.count[group];
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (select[lane_group(select_mode, lane)]) begin
        sums_o.mean[lane]  = prev_i.mean[lane];
        sums_o.power[lane] = prev_i.power[lane];
      end else begin
        sums_o.mean[lane]  = held_i.mean[lane];
        sums_o.power[lane] = held_i.power[lane];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `TIC_OG_DEFER_ASSERT(a_run_not_at_decision, !(run_i.run && decide_i))
  `TIC_OG_DEFER_ASSERT(a_run_after_decision, run_i.run |-> $past(decide_i))
  `TIC_OG_DEFER_ASSERT(a_known, !$isunknown({held_ran_q, held_waits_q, previous_ran_q,
                                             previous_waits_q, restart_seen_q}))
  `TIC_OG_DEFER_ASSERT(a_restart_drops,
                       decide_i && restart_seen_q |=> {previous_waits_q, previous_ran_q} == '0)
  `TIC_OG_DEFER_ASSERT(a_waits_ran, decide_i |=> (previous_waits_q & ~$past(previous_ran_q)) == '0)
  `TIC_OG_DEFER_ASSERT(a_late_ran, (held_waits_q & ~held_ran_q) == '0)

  `undef TIC_OG_DEFER_ASSERT
`endif

endmodule
