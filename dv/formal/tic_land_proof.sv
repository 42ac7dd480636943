// Proof top of the trim landing: software moves and calibration resets under free traffic.
module tic_land_proof
  import tic_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        frame_sync_i,
    input logic        slot_valid_i,
    input ctx_cmd_t    ctx_cmd_i,
    input trim_cmd_t   trim_cmd_i,
    input loop_write_t loop_write_i,
    input logic        loop_read_i,
    input logic        loop_commit_i,
    input lane_idx_t   watch_lane_i
);

  frame_ctrl_t              slot_ctrl;
  coef_set_t    [BANKS-1:0] bank;
  ctx_status_t              ctx_status;
  trim_status_t             trim_status;
  ctx_link_t                ctx_link;
  trim_link_t               trim_link;
  trim_code_t   [LANES-1:0] trim_code;
  logic                     trim_update;
  logic                     event_busy;

  tic_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Automatic events share the strobe and landing of software moves, so only moves are driven.
  tic_formal_env #(
      .LoadData(1'b0),
      .PairData(1'b0)
  ) u_env (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_sync_i (frame_sync_i),
      .slot_valid_i (slot_valid_i),
      .ctx_cmd_i    (ctx_cmd_i),
      .trim_cmd_i   (trim_cmd_i),
      .loop_write_i (loop_write_i),
      .loop_read_i  (loop_read_i),
      .loop_commit_i(loop_commit_i),
      .auto_event_i ('0),
      .slot_ctrl_o  (slot_ctrl),
      .bank_o       (bank),
      .ctx_status_o (ctx_status),
      .trim_status_o(trim_status),
      .ctx_link_o   (ctx_link),
      .trim_link_o  (trim_link),
      .trim_code_o  (trim_code),
      .trim_update_o(trim_update)
  );

  // The held pairs go through multipliers that the solver cannot afford at the landing depth, so
  // the proof carries zeros and checks the schedule. Simulation checks the pair values.
  tic_land_check #(
      .CheckPair(1'b0)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .watch_lane_i (watch_lane_i),
      .ctx_cmd_i    (ctx_cmd_i),
      .trim_cmd_i   (trim_cmd_i),
      .ctx_status_i (ctx_status),
      .trim_status_i(trim_status),
      .ctx_link_i   (ctx_link),
      .trim_link_i  (trim_link),
      .slot_ctrl_i  (slot_ctrl),
      .bank_i       (bank),
      .trim_update_i(trim_update),
      .auto_accept_i(1'b0),
      .busy_o       (event_busy)
  );

  logic unused_proof;
  assign unused_proof = ^trim_code;

  m_watch_lane_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni) watch_lane_i == $past(watch_lane_i));

  // The loops hold skew write-backs while an event is busy.
  m_loop_holds_skew :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !(event_busy && loop_write_i.valid && loop_write_i.field == FIELD_SKEW &&
    loop_write_i.lane == watch_lane_i));

endmodule
