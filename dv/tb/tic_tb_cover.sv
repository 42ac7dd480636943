// The cover points read a few fields of each unit link.
// verilator lint_off UNUSEDSIGNAL
module tic_tb_cover
  import tic_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          rst_sync_n,
    input logic                          in_valid_i,
    input logic                          frame_sync_i,
    input logic                          psel_i,
    input logic                          penable_i,
    input logic                          pready_o,
    input logic                          pslverr_o,
    input logic                          m_axis_tvalid_o,
    input logic            [TUSER_W-1:0] m_axis_tuser_o,
    input logic                          trim_update_o,
    input logic                          irq_o,
    input ctx_cmd_t                      ctx_cmd,
    input ctx_status_t                   ctx_status,
    input ctx_link_t                     ctx_link,
    input trim_link_t                    trim_link,
    input trim_status_t                  trim_status,
    input logic                          loop_commit,
    input qual_decision_t                decision,
    input qual_status_t                  qual_status,
    input auto_status_t                  auto_status,
    input cal_status_t                   cal_status,
    input capture_status_t               capture_status
);

  logic [GROUPS-1:0] disc;
  logic [ LANES-1:0] overrange;

  assign disc      = m_axis_tuser_o[TUSER_W-1-:GROUPS];
  assign overrange = m_axis_tuser_o[LANES-1:0];

  // COEFFICIENT LOADS
  cover_apply_at_sync :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n)
    ctx_status.apply_pending && frame_sync_i && in_valid_i);
  cover_apply_now :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n)
    ctx_cmd.apply_req && !ctx_cmd.apply_at_sync && in_valid_i);
  cover_apply_refused :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) ctx_status.apply_refused);

  // MODE SWITCH
  cover_switch_to_dual :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n)
    ctx_link.switch_take && ctx_link.switch_mode == MODE_DUAL);
  cover_switch_to_single :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n)
    ctx_link.switch_take && ctx_link.switch_mode == MODE_SINGLE);
  cover_switch_refused :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) ctx_status.switch_refused);
  cover_switch_flagged :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) m_axis_tvalid_o && |disc);

  // FREEZE, RESTART AND REFERENCE
  cover_freeze_release :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) $fell(ctx_cmd.freeze));
  cover_cal_reset :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) ctx_link.cal_take && in_valid_i);
  cover_ref_change :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) ctx_cmd.ref_change);

  // TRIM HANDOFF
  cover_trim_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) trim_update_o && in_valid_i);
  cover_trim_landing :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) trim_link.land_now);
  cover_trim_rail :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) trim_status.rail);
  cover_move_refused :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) trim_status.move_refused);

  // CALIBRATION PLANE
  cover_loop_commit :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) loop_commit);
  cover_qual_pass :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) decision.decide && |decision.pass);
  cover_qual_loss :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) |qual_status.loss);
  cover_acquire_landed :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n)
    auto_status.landed && auto_status.landed_acquire);
  cover_track_landed :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n)
    auto_status.landed && !auto_status.landed_acquire);
  cover_auto_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) auto_status.dropped);
  cover_estimate_range :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) cal_status.est_range);

  // STREAM, CAPTURE, INTERRUPT AND BUS
  cover_overrange :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) m_axis_tvalid_o && |overrange);
  cover_capture_done :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) capture_status.done_pulse);
  cover_irq :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) $rose(irq_o));
  cover_slave_error :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n)
    psel_i && penable_i && pready_o && pslverr_o);
  cover_reset_in_traffic :
  cover property (@(posedge clk_i) $fell(rst_ni) && in_valid_i);

  // MODE AND CALIBRATION STATE
  covergroup mode_state_cg @(posedge clk_i);
    option.per_instance = 1;
    mode: coverpoint ctx_link.mode iff (rst_sync_n && in_valid_i) {
      bins single = {MODE_SINGLE}; bins dual = {MODE_DUAL};
    }
    state: coverpoint cal_status.state[0] iff (rst_sync_n && in_valid_i) {
      bins settle = {CAL_SETTLE}; bins acquire = {CAL_ACQUIRE}; bins track = {CAL_TRACK};
    }
    mode_by_state: cross mode, state;
  endgroup

  mode_state_cg mode_state = new();

endmodule

bind tic_top tic_tb_cover u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rst_sync_n     (rst_sync_n),
    .in_valid_i     (in_valid_i),
    .frame_sync_i   (frame_sync_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .trim_update_o  (trim_update_o),
    .irq_o          (irq_o),
    .ctx_cmd        (ctx_cmd),
    .ctx_status     (ctx_status),
    .ctx_link       (ctx_link),
    .trim_link      (trim_link),
    .trim_status    (trim_status),
    .loop_commit    (loop_commit),
    .decision       (decision),
    .qual_status    (qual_status),
    .auto_status    (auto_status),
    .cal_status     (cal_status),
    .capture_status (capture_status)
);
