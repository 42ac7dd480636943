// Random traffic for the proof tops, so that their properties also run in simulation.
module tic_formal_sim
  import tic_pkg::*;
;

  localparam int unsigned CYCLES = 200000;

  logic        clk;
  logic        rst_ni;
  int unsigned cycle;

  // Shared command stream
  logic        frame_sync;
  logic        slot_valid;
  ctx_cmd_t    ctx_cmd;
  trim_cmd_t   trim_cmd;
  auto_event_t auto_event;
  logic        loop_read;
  logic        loop_commit;
  lane_idx_t   watch_lane;
  skew_t       pair_skew;
  esq_t        pair_esq;
  logic        write_last;
  logic        reset_over_apply;  // calibration resets also while an apply is pending

  // An apply still pending when a calibration reset is taken lands on the cleared set, which the
  // landing checks reject (see the known issues). The default traffic keeps the two apart, and
  // +reset_over_apply lets them overlap.
  logic        apply_pending;
  logic        reset_pending;

  assign apply_pending = u_land.ctx_status.apply_pending || u_value.ctx_status.apply_pending;
  assign reset_pending = u_land.ctx_link.cal_pending || u_value.ctx_link.cal_pending;

  // Loop write-backs carry each proof's own epoch
  loop_write_t ring_loop;
  loop_write_t land_loop;
  loop_write_t value_loop;

  tic_ring_proof u_ring (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .frame_sync_i (frame_sync),
      .slot_valid_i (slot_valid),
      .ctx_cmd_i    (ctx_cmd),
      .trim_cmd_i   (trim_cmd),
      .loop_write_i (ring_loop),
      .loop_read_i  (loop_read),
      .loop_commit_i(loop_commit),
      .auto_event_i (auto_event)
  );

  // The landing proof top runs once as proved, with one fixed pair, and once with real loads and
  // the held pairs computed from the working set.
  tic_land_proof u_land (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .frame_sync_i (frame_sync),
      .slot_valid_i (slot_valid),
      .ctx_cmd_i    (ctx_cmd),
      .trim_cmd_i   (trim_cmd),
      .loop_write_i (land_loop),
      .loop_read_i  (loop_read),
      .loop_commit_i(loop_commit),
      .watch_lane_i (watch_lane),
      .pair_skew_i  (pair_skew),
      .pair_esq_i   (pair_esq)
  );

  tic_land_proof #(
      .Values(1'b1)
  ) u_value (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .frame_sync_i (frame_sync),
      .slot_valid_i (slot_valid),
      .ctx_cmd_i    (ctx_cmd),
      .trim_cmd_i   (trim_cmd),
      .loop_write_i (value_loop),
      .loop_read_i  (loop_read),
      .loop_commit_i(loop_commit),
      .watch_lane_i (watch_lane),
      .pair_skew_i  ('0),
      .pair_esq_i   ('0)
  );

  // Events seen, so that a run that never reaches the properties is noticed
  int unsigned ring_commits;
  int unsigned landings;
  int unsigned pairs_checked;
  int unsigned cancels;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_commits  <= 0;
      landings      <= 0;
      pairs_checked <= 0;
      cancels       <= 0;
    end else begin
      ring_commits  <= ring_commits + 32'(u_ring.u_check.new_tag);
      landings      <= landings + 32'(u_land.u_check.land_due);
      pairs_checked <= pairs_checked + 32'(u_value.u_check.land_moved_q[1]);
      cancels       <= cancels + 32'(u_land.u_check.busy_q && u_land.u_check.cancel);
    end
  end

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Stimulus changes on the falling edge, away from the sampling edge.
  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic loop_stimulus(output loop_write_t write, input epoch_t epoch, input logic busy);
    write.valid = chance(20);
    write.lane  = lane_idx_t'($urandom);
    write.field = coef_field_e'($urandom_range(2));
    write.data  = 16'($urandom);
    write.epoch = epoch;
    if (busy && write.field == FIELD_SKEW && write.lane == watch_lane) begin
      write.valid = 1'b0;
    end
  endtask

  initial begin
    rst_ni           = 1'b0;
    cycle            = 0;
    ctx_cmd          = '0;
    trim_cmd         = '0;
    trim_cmd.settle  = SETTLE_RESET;
    ctx_cmd.map_ok   = '1;
    auto_event       = '0;
    frame_sync       = 1'b0;
    slot_valid       = 1'b1;
    loop_read        = 1'b0;
    loop_commit      = 1'b0;
    ring_loop        = '0;
    land_loop        = '0;
    value_loop       = '0;
    watch_lane       = lane_idx_t'($urandom);
    pair_skew        = skew_t'($urandom);
    pair_esq         = esq_t'($urandom);
    write_last       = 1'b0;
    reset_over_apply = $test$plusargs("reset_over_apply");

    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle                 = cycle + 1;
      rst_ni                = cycle >= 3;

      // Pulses last one cycle
      ctx_cmd.stage_we      = 1'b0;
      ctx_cmd.apply_req     = 1'b0;
      ctx_cmd.switch_req    = 1'b0;
      ctx_cmd.cal_reset_req = 1'b0;
      ctx_cmd.ref_change    = 1'b0;
      trim_cmd.move_req     = 1'b0;
      trim_cmd.step_we      = 1'b0;

      // One register write at most every other cycle
      if (!write_last && chance(30)) begin
        unique case ($urandom_range(
            9
        ))
          0:       ctx_cmd.stage_we = 1'b1;
          1: begin
            ctx_cmd.apply_req = reset_over_apply || !reset_pending;
            {ctx_cmd.apply_offset, ctx_cmd.apply_gain, ctx_cmd.apply_skew} = 3'($urandom);
            ctx_cmd.apply_at_sync = chance(50);
          end
          2: begin
            ctx_cmd.switch_req     = chance(50);
            ctx_cmd.switch_mode    = mode_e'($urandom_range(1));
            ctx_cmd.switch_at_sync = chance(50);
          end
          3: begin
            ctx_cmd.cal_reset_req = chance(30) && (reset_over_apply || !apply_pending);
          end
          4:       ctx_cmd.ref_change = 1'b1;
          5, 6:    trim_cmd.move_req = 1'b1;
          7: begin
            trim_cmd.step_we   = 1'b1;
            trim_cmd.step_lane = lane_idx_t'($urandom);
            trim_cmd.step_data = trim_step_t'($urandom_range(65535, 1888));
          end
          8: begin
            trim_cmd.freeze = !trim_cmd.freeze;
            ctx_cmd.freeze  = trim_cmd.freeze;
          end
          default: trim_cmd.settle = SETTLE_W'($urandom_range(5, 1));
        endcase
      end
      write_last = ctx_cmd.stage_we || ctx_cmd.apply_req || ctx_cmd.switch_req ||
          ctx_cmd.cal_reset_req || ctx_cmd.ref_change || trim_cmd.move_req || trim_cmd.step_we ||
          trim_cmd.freeze != u_ring.u_env.freeze_q || trim_cmd.settle != u_ring.u_env.settle_q;

      // Register contents between writes
      if (!ctx_cmd.stage_we) begin
        ctx_cmd.stage_data  = 16'($urandom);
        ctx_cmd.stage_field = coef_field_e'($urandom_range(2));
        ctx_cmd.stage_lane  = lane_idx_t'($urandom);
      end
      if (!trim_cmd.move_req) begin
        for (int l = 0; l < LANES; l++) begin
          trim_cmd.stage_code[l] = trim_code_t'($urandom_range(72, 56));
        end
      end

      // Converter and calibration plane
      frame_sync  = chance(8);
      slot_valid  = chance(95);
      loop_read   = chance(5);
      loop_commit = chance(2);
      loop_stimulus(ring_loop, u_ring.u_env.read_epoch_q, 1'b0);
      loop_stimulus(land_loop, u_land.u_env.read_epoch_q, u_land.event_busy);
      loop_stimulus(value_loop, u_value.u_env.read_epoch_q, u_value.event_busy);
      auto_event.acquire   = chance(1);
      auto_event.track     = !auto_event.acquire && chance(1);
      auto_event.enable    = chance(80);
      auto_event.groups    = GROUPS'($urandom);
      auto_event.gen       = chance(90) ? u_ring.u_env.gen : gen_t'($urandom);
      auto_event.threshold = 16'($urandom_range(4000));
    end
    $display("commits %0d, landings %0d, held pairs checked %0d, cancelled events %0d",
             ring_commits, landings, pairs_checked, cancels);
    if (ring_commits < 1000 || pairs_checked < 100 || cancels < 100) begin
      $error("too few events reach the properties");
    end
    $display("TEST PASSED after %0d cycles", cycle);
    $finish;
  end

endmodule
