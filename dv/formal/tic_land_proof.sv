// Proof top of the trim landing: software moves and calibration resets under free traffic.
module tic_land_proof
  import tic_pkg::*;
#(
    parameter bit Values = 1'b0  // real loads and held pairs, for simulation
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        frame_sync_i,
    input logic        slot_valid_i,
    input ctx_cmd_t    ctx_cmd_i,
    input trim_cmd_t   trim_cmd_i,
    input loop_write_t loop_write_i,
    input logic        loop_read_i,
    input logic        loop_commit_i,
    input lane_idx_t   watch_lane_i,
    input skew_t       pair_skew_i,    // held pair of every landing without Values
    input esq_t        pair_esq_i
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
      .LoadData(Values),
      .PairData(Values)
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
      .pair_skew_i  (pair_skew_i),
      .pair_esq_i   (pair_esq_i),
      .slot_ctrl_o  (slot_ctrl),
      .bank_o       (bank),
      .ctx_status_o (ctx_status),
      .trim_status_o(trim_status),
      .ctx_link_o   (ctx_link),
      .trim_link_o  (trim_link),
      .trim_code_o  (trim_code),
      .trim_update_o(trim_update)
  );

  // The held pairs go through multipliers that the solver cannot afford, so the proof lands one free
  // pair, fixed for the run, on every moved channel and loads zeros elsewhere. A pair that lands
  // early, late or into the wrong bank then still shows. Simulation computes the real pairs.
  tic_land_check #(
      .CheckPair(Values)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .watch_lane_i (watch_lane_i),
      .pair_skew_i  (pair_skew_i),
      .pair_esq_i   (pair_esq_i),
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

  m_pair_skew_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni) pair_skew_i == $past(pair_skew_i));

  m_pair_esq_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni) pair_esq_i == $past(pair_esq_i));

  // The loops hold skew write-backs while an event is busy.
  m_loop_holds_skew :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !(event_busy && loop_write_i.valid && loop_write_i.field == FIELD_SKEW &&
    loop_write_i.lane == watch_lane_i));

endmodule
