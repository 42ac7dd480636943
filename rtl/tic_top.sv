// Turbana-TIADC calibration block: sample path, commit ring, trim events and registers.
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

  logic                       rst_sync_n;

  logic                       slot_valid;
  logic                       slot_sync;
  frame_ctrl_t                slot_ctrl;
  ingest_frame_t              ingest_frame;
  corr_frame_t                corr_frame;
  out_frame_t                 fdcorr_frame;
  coef_set_t      [BANKS-1:0] bank;

  ingest_cfg_t                ingest_cfg;
  ingest_status_t             ingest_status;
  ctx_cmd_t                   ctx_cmd;
  ctx_status_t                ctx_status;
  trim_cmd_t                  trim_cmd;
  trim_status_t               trim_status;
  trim_link_t                 trim_link;
  ctx_link_t                  ctx_link;
  loop_write_t                loop_write;
  logic                       loop_commit;
  // The epoch is read by the estimator loops, which are not in this build.
  /* verilator lint_off UNUSEDSIGNAL */
  epoch_t                     epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  // The estimator loops are not in this build, so their write port is idle.
  assign loop_write  = '0;
  assign loop_commit = 1'b0;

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
      .clk_i  (clk_i),
      .rst_ni (rst_sync_n),
      .frame_i(ingest_frame),
      .bank_i (bank),
      .frame_o(corr_frame)
  );

  tic_fdcorr u_fdcorr (
      .clk_i  (clk_i),
      .rst_ni (rst_sync_n),
      .frame_i(corr_frame),
      .bank_i (bank),
      .frame_o(fdcorr_frame)
  );

  tic_out u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .frame_i        (fdcorr_frame),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o)
  );

  // COEFFICIENTS AND TRIM
  tic_ctx u_ctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .slot_valid_i (slot_valid),
      .slot_sync_i  (slot_sync),
      .slot_ctrl_o  (slot_ctrl),
      .bank_o       (bank),
      .cmd_i        (ctx_cmd),
      .status_o     (ctx_status),
      .trim_link_i  (trim_link),
      .ctx_link_o   (ctx_link),
      .loop_write_i (loop_write),
      .loop_commit_i(loop_commit),
      .epoch_o      (epoch)
  );

  tic_trim u_trim (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .cmd_i        (trim_cmd),
      .status_o     (trim_status),
      .lane_map_i   (ingest_cfg.lane_map),
      .ctx_link_i   (ctx_link),
      .trim_link_o  (trim_link),
      .trim_code_o  (trim_code_o),
      .trim_update_o(trim_update_o)
  );

  // REGISTERS
  tic_csr u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .ingest_cfg_o   (ingest_cfg),
      .ingest_status_i(ingest_status),
      .ctx_cmd_o      (ctx_cmd),
      .ctx_status_i   (ctx_status),
      .trim_cmd_o     (trim_cmd),
      .trim_status_i  (trim_status),
      .irq_o          (irq_o)
  );

endmodule
