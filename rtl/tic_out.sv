// AXI4-Stream formatter for the corrected frames.
module tic_out
  import tic_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  out_frame_t                    frame_i,
    input  ingest_frame_t                 ingest_frame_i,
    output logic                          m_axis_tvalid_o,
    output logic            [TDATA_W-1:0] m_axis_tdata_o,
    output logic            [TUSER_W-1:0] m_axis_tuser_o,
    output out_frame_t                    tap_o,
    input  capture_cmd_t                  capture_cmd_i,
    output capture_status_t               capture_status_o,
    input  capture_read_t                 capture_read_i,
    output logic            [ APB_DW-1:0] capture_rdata_o
);

  // BEAT
  logic               tvalid_q;
  logic [TDATA_W-1:0] tdata_d;
  logic [TDATA_W-1:0] tdata_q;
  logic [TUSER_W-1:0] tuser_d;
  logic [TUSER_W-1:0] tuser_q;

  always_comb begin
    if (frame_i.meta.valid) begin
      tdata_d = frame_i.data;
      tuser_d = {frame_i.disc, frame_i.clip};
    end else begin
      tdata_d = '0;
      tuser_d = '0;
    end
  end

  // TDATA and TUSER are reset as well, because they must read zero whenever TVALID is low,
  // including the cycles between an asynchronous reset and the next clock edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      tdata_q  <= '0;
      tuser_q  <= '0;
    end else begin
      tvalid_q <= frame_i.meta.valid;
      tdata_q  <= tdata_d;
      tuser_q  <= tuser_d;
    end
  end

  // TAP
  // The calibration plane sees each beat with its slot's control in the cycle it is on the port.
  frame_meta_t meta_q;
  logic [GROUPS-1:0] disc_q;
  logic [LANES-1:0] clip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
      disc_q <= '0;
      clip_q <= '0;
    end else begin
      meta_q <= frame_i.meta;
      disc_q <= frame_i.meta.valid ? frame_i.disc : '0;
      clip_q <= frame_i.meta.valid ? frame_i.clip : '0;
    end
  end

  out_frame_t tap;

  assign tap.meta = meta_q;
  assign tap.disc = disc_q;
  assign tap.clip = clip_q;
  assign tap.data = tdata_q;
  assign tap_o = tap;

  // CAPTURE BUFFER
  // The buffer stores the beat from the port registers, so a stored frame is exactly what the
  // stream carried.
  tic_capture u_capture (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .beat_i  (tap),
      .ingest_i(ingest_frame_i),
      .cmd_i   (capture_cmd_i),
      .status_o(capture_status_o),
      .read_i  (capture_read_i),
      .rdata_o (capture_rdata_o)
  );

  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o  = tdata_q;
  assign m_axis_tuser_o  = tuser_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_OUT_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  logic [TUSER_W-1:0] frame_flags;
  assign frame_flags = {frame_i.disc, frame_i.clip};

  `TIC_OUT_ASSERT(a_meta_known, !$isunknown(frame_i.meta))
  `TIC_OUT_ASSERT(a_tvalid_known, !$isunknown(m_axis_tvalid_o))
  `TIC_OUT_ASSERT(a_beat_known, m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o, m_axis_tuser_o}))
  `TIC_OUT_ASSERT(a_idle_beat_zero,
                  !m_axis_tvalid_o |-> m_axis_tdata_o == '0 && m_axis_tuser_o == '0)
  `TIC_OUT_ASSERT(a_tvalid_latency, ##1 m_axis_tvalid_o == $past(frame_i.meta.valid))
  `TIC_OUT_ASSERT(a_tuser_flags, m_axis_tvalid_o |-> m_axis_tuser_o == $past(frame_flags))

  `undef TIC_OUT_ASSERT
`endif

endmodule
