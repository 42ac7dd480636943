// Trim events of software moves and calibration resets, followed from request to landing.
module tic_land_check
  import tic_pkg::*;
#(
    parameter bit CheckPair = 1'b1  // compute the held pair, else expect pair_skew_i and pair_esq_i
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  lane_idx_t                watch_lane_i,   // the one channel whose held pair is checked
    input  skew_t                    pair_skew_i,
    input  esq_t                     pair_esq_i,
    input  ctx_cmd_t                 ctx_cmd_i,
    input  trim_cmd_t                trim_cmd_i,
    input  ctx_status_t              ctx_status_i,
    input  trim_status_t             trim_status_i,
    input  ctx_link_t                ctx_link_i,
    input  trim_link_t               trim_link_i,
    input  frame_ctrl_t              slot_ctrl_i,
    input  coef_set_t    [BANKS-1:0] bank_i,
    input  logic                     trim_update_i,
    input  logic                     auto_accept_i,  // automatic event accepted at the next edge
    output logic                     busy_o          // an event is waiting to land
);

  // Values below belong to slot n in the cycle after edge n. A command pulse seen in that cycle was
  // written by the APB transfer that completed at edge n.
  localparam int unsigned AGE_W = $clog2(TRIM_PREP + 1);
  localparam logic [AGE_W-1:0] AGE_STROBE = AGE_W'(TRIM_PREP);
  localparam int unsigned MOVE_W = TRIM_W + STEP_W + 2;

  typedef logic signed [MOVE_W-1:0] move_t;

  // Event as the trim events define it
  logic                 busy_q;
  logic                 strobed_q;
  logic                 moved_q;  // the watched channel moves or is cleared
  logic                 tracked_q;  // a software move or calibration reset, whose values are known
  logic  [   AGE_W-1:0] age_q;  // slots since acceptance, saturating
  logic  [  SETTLE_W:0] land_count_q;  // slots until the landing
  skew_t                skew_before_q;
  skew_t                skew_after_q;
  esq_t                 esq_after_q;
  logic                 cal_wait_q;  // calibration reset requested and not yet taken
  logic                 cancel_q;  // calibration reset requested while the event is busy
  logic                 booted_q;  // the reset codes of slot 0 have been strobed

  // Landing slot, one and two cycles back
  logic  [         1:0] landed_q;
  logic  [         1:0] land_moved_q;
  bank_t                tag_before_q;  // tag seen in the cycle before
  skew_t                land_skew_q;  // held pair of the last landing
  esq_t                 land_esq_q;

  // Request
  logic                 accept;
  logic                 cancel;
  logic                 strobe;
  logic                 land_due;
  logic                 free_two;
  move_t                code_move;
  move_t                skew_moved;
  skew_t                skew_held;
  logic  [2*SKEW_W-1:0] square;
  esq_t                 esq_held;

  // HELD PAIR OF THE WATCHED CHANNEL
  always_comb begin
    code_move = move_t'($signed({1'b0, trim_cmd_i.stage_code[watch_lane_i]})) -
        move_t'($signed({1'b0, trim_status_i.code[watch_lane_i]}));
    skew_moved = move_t'(ctx_status_i.work_set[watch_lane_i].skew) -
        code_move * move_t'($signed({1'b0, trim_status_i.step[watch_lane_i]}));
    if (skew_moved > move_t'(SKEW_MAX)) begin
      skew_held = SKEW_MAX;
    end else if (skew_moved < move_t'(SKEW_MIN)) begin
      skew_held = SKEW_MIN;
    end else begin
      skew_held = skew_t'(skew_moved);
    end
    square   = (2 * SKEW_W)'(skew_held) * (2 * SKEW_W)'(skew_held);
    esq_held = esq_t'((square + (1 << 14)) >> 15);
    if (!CheckPair) begin
      skew_held = pair_skew_i;
      esq_held  = pair_esq_i;
    end
  end

  // EVENT
  assign accept   = trim_cmd_i.move_req && !trim_status_i.move_refused;
  assign free_two = ctx_status_i.free_banks >= 3'd2;

  // A switch on any slot of a busy event cancels it, and a calibration reset from the slot after its
  // request. A landing slot that is also a switch slot makes no landing commit.
  assign cancel   = ctx_link_i.switch_take || cancel_q;
  assign strobe   = busy_q && !strobed_q && !cancel && booted_q && trim_update_i;
  assign land_due = busy_q && strobed_q && !cancel && land_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      strobed_q     <= 1'b0;
      moved_q       <= 1'b0;
      tracked_q     <= 1'b0;
      age_q         <= '0;
      land_count_q  <= '0;
      skew_before_q <= '0;
      skew_after_q  <= '0;
      esq_after_q   <= '0;
      cal_wait_q    <= 1'b0;
      cancel_q      <= 1'b0;
      booted_q      <= 1'b0;
    end else begin
      booted_q   <= booted_q || trim_update_i;
      cal_wait_q <= ctx_cmd_i.cal_reset_req || (cal_wait_q && !ctx_link_i.cal_take);
      cancel_q   <= 1'b0;
      if (age_q != AGE_STROBE) begin
        age_q <= age_q + 1'b1;
      end
      if (busy_q && strobed_q && land_count_q != '0) begin
        land_count_q <= land_count_q - 1'b1;
      end

      if (ctx_link_i.cal_take) begin
        // The calibration reset strobes the reset codes and lands the cleared set.
        busy_q        <= 1'b1;
        strobed_q     <= 1'b1;
        moved_q       <= 1'b1;
        tracked_q     <= 1'b1;
        land_count_q  <= {1'b0, trim_cmd_i.settle};
        skew_after_q  <= '0;
        esq_after_q   <= '0;
        skew_before_q <= '0;
        // A request on the take slot cancels the landing from the next slot.
        cancel_q      <= ctx_cmd_i.cal_reset_req;
      end else if (cancel || land_due || (busy_q && ctx_cmd_i.cal_reset_req)) begin
        busy_q    <= !(cancel || land_due);
        strobed_q <= strobed_q && !(cancel || land_due);
        cancel_q  <= !(cancel || land_due);
      end else if (auto_accept_i && !busy_q) begin
        // Its held pairs come from the estimators, so only its schedule is followed.
        busy_q    <= 1'b1;
        strobed_q <= 1'b0;
        age_q     <= '0;
        moved_q   <= 1'b0;
        tracked_q <= 1'b0;
      end else if (accept && !busy_q) begin
        busy_q        <= !cal_wait_q;
        strobed_q     <= 1'b0;
        age_q         <= AGE_W'(1);
        moved_q       <= trim_cmd_i.stage_code[watch_lane_i] != trim_status_i.code[watch_lane_i];
        tracked_q     <= 1'b1;
        skew_before_q <= ctx_status_i.work_set[watch_lane_i].skew;
        skew_after_q  <= skew_held;
        esq_after_q   <= esq_held;
      end else if (strobe) begin
        strobed_q    <= 1'b1;
        land_count_q <= {1'b0, trim_cmd_i.settle};
      end
    end
  end

  assign busy_o = busy_q;

  // LANDING SLOT HISTORY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q     <= '0;
      land_moved_q <= '0;
      tag_before_q <= '0;
      land_skew_q  <= '0;
      land_esq_q   <= '0;
    end else begin
      landed_q     <= {landed_q[0], land_due};
      land_moved_q <= {land_moved_q[0], land_due && moved_q};
      tag_before_q <= slot_ctrl_i.bank;
      if (land_due) begin
        land_skew_q <= skew_after_q;
        land_esq_q  <= esq_after_q;
      end
    end
  end

  // PROPERTIES
  // Strobe slot: the first slot of at least k + TRIM_PREP with two banks free.
  a_strobe_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(busy_q && !strobed_q && !cancel && !cal_wait_q && age_q == AGE_STROBE && free_two) ||
    trim_update_i);

  a_strobe_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !strobe || (age_q == AGE_STROBE && free_two));

  // Moves are refused while an event or a calibration reset landing is busy.
  a_move_refused_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(trim_cmd_i.move_req && busy_q && !cancel) || trim_status_i.move_refused);

  // Landing slot: strobe slot + 1 + S, and no landing for a cancelled event.
  a_land_on_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !land_due || trim_link_i.land_now);

  a_land_only_on_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(trim_link_i.land_now && !ctx_link_i.switch_take) || land_due);

  // The compensation is absent before the landing slot and committed on it.
  a_skew_before_landing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(busy_q && tracked_q && !ctx_link_i.cal_take) ||
    ctx_status_i.work_set[watch_lane_i].skew == skew_before_q);

  a_land_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !landed_q[0] || slot_ctrl_i.bank != tag_before_q);

  a_land_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !land_moved_q[1] || (bank_i[tag_before_q][watch_lane_i].skew == land_skew_q &&
    bank_i[tag_before_q][watch_lane_i].esq == land_esq_q));

endmodule
