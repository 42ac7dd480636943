// Commit sequencer and trim unit wired as in tic_top, with their commands held to the register protocol.
module tic_formal_env
  import tic_pkg::*;
#(
    // Without them the sets carry zeros and the landings carry the given pair, which leaves every
    // commit and landing decision in place and keeps the multipliers out of the proofs.
    parameter bit LoadData = 1'b1,  // staging and loop write-back values
    parameter bit PairData = 1'b1   // held pairs of trim events, else pair_skew_i and pair_esq_i
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     frame_sync_i,
    input  logic                     slot_valid_i,
    input  ctx_cmd_t                 ctx_cmd_i,
    input  trim_cmd_t                trim_cmd_i,
    input  loop_write_t              loop_write_i,
    input  logic                     loop_read_i,    // the loops read the working set
    input  logic                     loop_commit_i,
    input  auto_event_t              auto_event_i,
    input  skew_t                    pair_skew_i,    // held pair of every channel without PairData
    input  esq_t                     pair_esq_i,
    output frame_ctrl_t              slot_ctrl_o,
    output coef_set_t    [BANKS-1:0] bank_o,
    output ctx_status_t              ctx_status_o,
    output trim_status_t             trim_status_o,
    output ctx_link_t                ctx_link_o,
    output trim_link_t               trim_link_o,
    output trim_code_t   [LANES-1:0] trim_code_o,
    output logic                     trim_update_o
);

  logic                        slot_sync_q;  // ingest input register of frame_sync_i
  ctx_link_t                   ctx_next;
  trim_link_t                  trim_next;
  epoch_t                      epoch;
  gen_t                        gen;
  gen_t                        gen_next;
  auto_status_t                auto_status;
  lane_map_t    [   MODES-1:0] lane_map;
  logic         [        15:0] stage_data_q;
  logic                        freeze_q;
  logic         [SETTLE_W-1:0] settle_q;
  logic                        write_q;  // an APB write completed at the last edge
  logic                        write_now;
  epoch_t                      read_epoch_q;  // epoch at the loops' last read

  ctx_cmd_t                    ctx_cmd;
  loop_write_t                 loop_write;
  trim_link_t                  trim_link;

  // COEFFICIENT DATA
  always_comb begin
    ctx_cmd    = ctx_cmd_i;
    loop_write = loop_write_i;
    trim_link  = trim_link_o;
    if (!LoadData) begin
      ctx_cmd.stage_data = '0;
      loop_write.data    = '0;
    end
    if (!PairData) begin
      trim_link.land_skew = {LANES{pair_skew_i}};
      trim_link.land_esq  = {LANES{pair_esq_i}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_sync_q <= 1'b0;
    end else begin
      slot_sync_q <= frame_sync_i;
    end
  end

  // Identity maps, because the maps only route codes to physical lanes.
  always_comb begin
    for (int m = 0; m < MODES; m++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_map[m][l] = lane_idx_t'(l);
      end
    end
  end

  // UNITS
  tic_ctx u_ctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_valid_i (slot_valid_i),
      .slot_sync_i  (slot_sync_q),
      .frame_sync_i (frame_sync_i),
      .slot_ctrl_o  (slot_ctrl_o),
      .bank_o       (bank_o),
      .cmd_i        (ctx_cmd),
      .status_o     (ctx_status_o),
      .trim_link_i  (trim_link),
      .trim_next_i  (trim_next),
      .ctx_link_o   (ctx_link_o),
      .ctx_next_o   (ctx_next),
      .loop_write_i (loop_write),
      .loop_commit_i(loop_commit_i),
      .epoch_o      (epoch),
      .gen_o        (gen),
      .gen_next_o   (gen_next)
  );

  tic_trim u_trim (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_i        (trim_cmd_i),
      .status_o     (trim_status_o),
      .lane_map_i   (lane_map),
      .ctx_link_i   (ctx_link_o),
      .ctx_next_i   (ctx_next),
      .trim_link_o  (trim_link_o),
      .trim_next_o  (trim_next),
      .gen_next_i   (gen_next),
      .auto_event_i (auto_event_i),
      .auto_status_o(auto_status),
      .trim_code_o  (trim_code_o),
      .trim_update_o(trim_update_o)
  );

  logic unused_env;
  assign unused_env = ^{epoch, gen, auto_status};

  // REGISTER PROTOCOL
  // Every command pulse is one APB write, and a write takes a setup and an access cycle.
  // FREEZE and SETTLE change only with a register write.
  assign write_now = ctx_cmd_i.stage_we || ctx_cmd_i.apply_req || ctx_cmd_i.switch_req ||
                     ctx_cmd_i.cal_reset_req || ctx_cmd_i.ref_change || trim_cmd_i.move_req ||
                     trim_cmd_i.step_we || trim_cmd_i.freeze != freeze_q ||
                     trim_cmd_i.settle != settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_now;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_data_q <= ctx_cmd_i.stage_data;
    freeze_q     <= trim_cmd_i.freeze;
    settle_q     <= trim_cmd_i.settle;
  end

  m_one_write :
  assume property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      {
      ctx_cmd_i.stage_we,
      ctx_cmd_i.apply_req,
      ctx_cmd_i.switch_req,
      ctx_cmd_i.cal_reset_req,
      ctx_cmd_i.ref_change,
      trim_cmd_i.move_req,
      trim_cmd_i.step_we
    }
  ) <= 1);

  m_write_spacing :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !(write_q && write_now));

  m_stage_data_early :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !ctx_cmd_i.stage_we || ctx_cmd_i.stage_data == stage_data_q);

  m_one_freeze :
  assume property (@(posedge clk_i) disable iff (!rst_ni) ctx_cmd_i.freeze == trim_cmd_i.freeze);

  m_settle_range :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    trim_cmd_i.settle >= SETTLE_MIN && trim_cmd_i.settle <= SETTLE_MAX);

  m_step_range :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !trim_cmd_i.step_we || trim_cmd_i.step_data >= trim_step_t'(1888));

  // LOOP AND EVENT PROTOCOL
  // A write-back carries the epoch of the read it was computed from.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_epoch_q <= '0;
    end else if (loop_read_i) begin
      read_epoch_q <= epoch;
    end
  end

  m_loop_epoch :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !loop_write_i.valid || loop_write_i.epoch == read_epoch_q);

  m_loop_field :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !loop_write_i.valid || loop_write_i.field != FIELD_ESQ);

  m_auto_one_request :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !(auto_event_i.acquire && auto_event_i.track));

  m_learn_period :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !auto_event_i.learn || auto_event_i.learn_period != '0);

endmodule
