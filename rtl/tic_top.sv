// Turbana-TIADC calibration block: sample path, calibration plane, commit ring, trim and registers.
module tic_top
  import tic_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CONVERTER CORE
    input logic             in_valid_i,
    input adc_t [LANES-1:0] in_sample_i,
    input logic [LANES-1:0] in_ovr_i,
    input logic             frame_sync_i,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_AW-1:0] paddr_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pslverr_o,

    // AXI4-STREAM
    output logic               m_axis_tvalid_o,
    output logic [TDATA_W-1:0] m_axis_tdata_o,
    output logic [TUSER_W-1:0] m_axis_tuser_o,

    // ANALOG CLOCK GENERATOR
    output trim_code_t [LANES-1:0] trim_code_o,
    output logic                   trim_update_o,

    output logic irq_o
);

  logic                         rst_sync_n;

  // Sample path
  logic                         slot_valid;
  logic                         slot_sync;
  frame_ctrl_t                  slot_ctrl;
  ingest_frame_t                ingest_frame;
  corr_frame_t                  corr_frame;
  out_frame_t                   fdcorr_frame;
  out_frame_t                   tap;
  coef_set_t       [ BANKS-1:0] bank;

  // Registers and contexts
  ingest_cfg_t                  ingest_cfg;
  ingest_status_t               ingest_status;
  ctx_cmd_t                     ctx_cmd;
  ctx_status_t                  ctx_status;
  trim_cmd_t                    trim_cmd;
  trim_status_t                 trim_status;
  trim_link_t                   trim_link;
  trim_link_t                   trim_next;
  ctx_link_t                    ctx_link;
  ctx_link_t                    ctx_next;
  loop_write_t                  loop_write;
  logic                         loop_commit;
  epoch_t                       epoch;
  gen_t                         gen;
  gen_t                         gen_next;

  // Calibration plane
  cal_cfg_t                     cal_cfg;
  window_t                      window;
  window_sums_t                 window_sums;
  tap_terms_t                   tap_terms;
  qual_decision_t               decision;
  qual_status_t                 qual_status;
  msd_state_t                   msd_state;
  msd_state_t                   msd_snapshot;
  msd_ctrl_t                    msd_ctrl;
  og_state_t                    og_snapshot;
  acc_t            [ LANES-1:0] window_power;
  og_run_t                      og_run;
  og_result_t                   og_result;
  logic            [GROUPS-1:0] og_taken;
  auto_event_t                  auto_event;
  auto_status_t                 auto_status;
  cal_status_t                  cal_status;

  // Capture buffer
  capture_cmd_t                 capture_cmd;
  capture_status_t              capture_status;
  capture_read_t                capture_read;
  logic            [APB_DW-1:0] capture_rdata;

  // RESET
  tic_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // SAMPLE PATH
  tic_ingest u_ingest (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .in_valid_i  (in_valid_i),
      .in_sample_i (in_sample_i),
      .in_ovr_i    (in_ovr_i),
      .frame_sync_i(frame_sync_i),
      .slot_valid_o(slot_valid),
      .slot_sync_o (slot_sync),
      .slot_ctrl_i (slot_ctrl),
      .cfg_i       (ingest_cfg),
      .status_o    (ingest_status),
      .frame_o     (ingest_frame)
  );

  tic_offgain u_offgain (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .frame_i       (ingest_frame),
      .bank_i        (bank),
      .frame_o       (corr_frame),
      .terms_i       (tap_terms),
      .decision_i    (decision),
      .run_i         (og_run),
      .work_i        (ctx_status.work_set),
      .snapshot_o    (og_snapshot),
      .taken_o       (og_taken),
      .window_power_o(window_power),
      .result_o      (og_result)
  );

  tic_fdcorr u_fdcorr (
      .clk_i  (clk_i),
      .rst_ni (rst_sync_n),
      .frame_i(corr_frame),
      .bank_i (bank),
      .frame_o(fdcorr_frame)
  );

  tic_out u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .frame_i         (fdcorr_frame),
      .ingest_frame_i  (ingest_frame),
      .m_axis_tvalid_o (m_axis_tvalid_o),
      .m_axis_tdata_o  (m_axis_tdata_o),
      .m_axis_tuser_o  (m_axis_tuser_o),
      .tap_o           (tap),
      .capture_cmd_i   (capture_cmd),
      .capture_status_o(capture_status),
      .capture_read_i  (capture_read),
      .capture_rdata_o (capture_rdata)
  );

  // CALIBRATION PLANE
  tic_msd u_msd (
      .clk_i     (clk_i),
      .rst_ni    (rst_sync_n),
      .tap_i     (tap),
      .cfg_i     (cal_cfg),
      .ctrl_i    (msd_ctrl),
      .decision_i(decision),
      .window_o  (window),
      .sums_o    (window_sums),
      .terms_o   (tap_terms),
      .state_o   (msd_state),
      .snapshot_o(msd_snapshot)
  );

  tic_qual u_qual (
      .clk_i     (clk_i),
      .rst_ni    (rst_sync_n),
      .window_i  (window),
      .sums_i    (window_sums),
      .decision_o(decision),
      .status_o  (qual_status)
  );

  tic_calseq u_calseq (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .window_i     (window),
      .decision_i   (decision),
      .msd_i        (msd_state),
      .power_i      (window_power),
      .og_result_i  (og_result),
      .og_taken_i   (og_taken),
      .ctx_status_i (ctx_status),
      .ctx_link_i   (ctx_link),
      .epoch_i      (epoch),
      .gen_i        (gen),
      .freeze_i     (trim_cmd.freeze),
      .trim_status_i(trim_status),
      .auto_status_i(auto_status),
      .msd_ctrl_o   (msd_ctrl),
      .og_run_o     (og_run),
      .loop_write_o (loop_write),
      .loop_commit_o(loop_commit),
      .auto_event_o (auto_event),
      .status_o     (cal_status)
  );

  // COEFFICIENTS AND TRIM
  tic_ctx u_ctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .slot_valid_i (slot_valid),
      .slot_sync_i  (slot_sync),
      .frame_sync_i (frame_sync_i),
      .slot_ctrl_o  (slot_ctrl),
      .bank_o       (bank),
      .cmd_i        (ctx_cmd),
      .status_o     (ctx_status),
      .trim_link_i  (trim_link),
      .trim_next_i  (trim_next),
      .ctx_link_o   (ctx_link),
      .ctx_next_o   (ctx_next),
      .loop_write_i (loop_write),
      .loop_commit_i(loop_commit),
      .epoch_o      (epoch),
      .gen_o        (gen),
      .gen_next_o   (gen_next)
  );

  tic_trim u_trim (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .cmd_i        (trim_cmd),
      .status_o     (trim_status),
      .lane_map_i   (ingest_cfg.lane_map),
      .ctx_link_i   (ctx_link),
      .ctx_next_i   (ctx_next),
      .trim_link_o  (trim_link),
      .trim_next_o  (trim_next),
      .gen_next_i   (gen_next),
      .auto_event_i (auto_event),
      .auto_status_o(auto_status),
      .trim_code_o  (trim_code_o),
      .trim_update_o(trim_update_o)
  );

  // REGISTERS
  tic_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .ingest_cfg_o    (ingest_cfg),
      .ingest_status_i (ingest_status),
      .ctx_cmd_o       (ctx_cmd),
      .ctx_status_i    (ctx_status),
      .trim_cmd_o      (trim_cmd),
      .trim_status_i   (trim_status),
      .cal_cfg_o       (cal_cfg),
      .qual_status_i   (qual_status),
      .cal_status_i    (cal_status),
      .msd_state_i     (msd_snapshot),
      .og_state_i      (og_snapshot),
      .auto_dropped_i  (auto_status.dropped),
      .capture_cmd_o   (capture_cmd),
      .capture_status_i(capture_status),
      .capture_read_o  (capture_read),
      .capture_rdata_i (capture_rdata),
      .irq_o           (irq_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_TOP_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_sync_n) (prop));

  `TIC_TOP_ASSERT(a_trim_code_on_strobe, $changed(trim_code_o) |-> trim_update_o)

  `undef TIC_TOP_ASSERT
`endif

endmodule
