// Proof top of the commit ring: free commands, frame syncs, loop results and trim requests.
module tic_ring_proof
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
    input auto_event_t auto_event_i
);

  frame_ctrl_t              slot_ctrl;
  coef_set_t    [BANKS-1:0] bank;
  ctx_status_t              ctx_status;
  trim_status_t             trim_status;
  ctx_link_t                ctx_link;
  trim_link_t               trim_link;
  trim_code_t   [LANES-1:0] trim_code;
  logic                     trim_update;

  // Step learning and the event operands only move data, so they are tied off.
  auto_event_t              auto_event;

  always_comb begin
    auto_event              = auto_event_i;
    auto_event.code         = '0;
    auto_event.base         = '0;
    auto_event.learn        = 1'b0;
    auto_event.learn_groups = '0;
  end

  tic_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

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
      .auto_event_i (auto_event),
      .pair_skew_i  ('0),
      .pair_esq_i   ('0),
      .slot_ctrl_o  (slot_ctrl),
      .bank_o       (bank),
      .ctx_status_o (ctx_status),
      .trim_status_o(trim_status),
      .ctx_link_o   (ctx_link),
      .trim_link_o  (trim_link),
      .trim_code_o  (trim_code),
      .trim_update_o(trim_update)
  );

  // RING RULES
  // Slot n's tag is seen in the cycle after edge n + 1, its free count and landing a cycle earlier.
  logic [2:0] free_q;
  logic       land_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 3'(BANKS - 1);
      land_q <= 1'b0;
    end else begin
      free_q <= ctx_status.free_banks;
      land_q <= trim_link.land_now && !ctx_link.switch_take && !ctx_link.cal_pending;
    end
  end

  tic_ring_rule_check u_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tag_i   (slot_ctrl.bank),
      .free_i  (free_q),
      .commit_i(land_q)
  );

  logic unused_proof;
  assign unused_proof = ^{trim_status, trim_code, trim_update, bank, ctx_status};

endmodule
