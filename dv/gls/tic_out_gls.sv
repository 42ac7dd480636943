// Gate-level check of the tic_out netlist from an unknown start.
`timescale 1ns / 1ps
module tic_out_gls;
  import tic_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned FRAMES = 400;
  localparam int unsigned ARM_FRAME = 20;
  localparam int unsigned READS = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  out_frame_t frame;
  ingest_frame_t ingest_frame;
  capture_cmd_t capture_cmd;
  capture_read_t capture_read;
  logic tvalid;
  logic [TDATA_W-1:0] tdata;
  logic [TUSER_W-1:0] tuser;
  out_frame_t tap;
  capture_status_t capture_status;
  logic [APB_DW-1:0] capture_rdata;
  int errors = 0;

  always #5 clk = ~clk;

  tic_out u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .frame_i         (frame),
      .ingest_frame_i  (ingest_frame),
      .m_axis_tvalid_o (tvalid),
      .m_axis_tdata_o  (tdata),
      .m_axis_tuser_o  (tuser),
      .tap_o           (tap),
      .capture_cmd_i   (capture_cmd),
      .capture_status_o(capture_status),
      .capture_read_i  (capture_read),
      .capture_rdata_o (capture_rdata)
  );

  // CONTROL OUTPUTS
  // Capture read data comes from the RAM and stays unknown until a frame is captured. Each output
  // is checked on its own, because Icarus reports a wide concatenation of them as unknown when
  // none of its bits is.
  task automatic check_known(input string when);
    if ($isunknown(tvalid) || $isunknown(tuser) || $isunknown(tdata) || $isunknown(tap) ||
        $isunknown(capture_status)) begin
      $display("FAIL %s: unknown control output tvalid %b tuser %b status %b tap.meta %b", when,
               tvalid, tuser, capture_status, tap.meta);
      errors++;
    end
  endtask

  initial begin
    int seed = 1;
    frame = '0;
    ingest_frame = '0;
    capture_cmd = '0;
    capture_read = '0;

    // RESET FROM UNKNOWN
    repeat (RESET_CYCLES) @(negedge clk);
    check_known("in reset");
    rst_n = 1'b1;
    @(negedge clk);
    check_known("first cycle after reset");

    // STREAM AND CAPTURE
    for (int n = 0; n < FRAMES; n++) begin
      capture_cmd.arm = (n == ARM_FRAME);
      for (int word = 0; word < $bits(frame) / 32 + 1; word++) begin
        frame[word*32+:32] = $urandom(seed);
      end
      @(negedge clk);
      check_known($sformatf("frame %0d", n));
      if (tvalid !== frame.meta.valid || tdata !== (frame.meta.valid ? frame.data : '0) ||
          tuser !== (frame.meta.valid ? {frame.disc, frame.clip} : '0)) begin
        $display("FAIL frame %0d: tvalid %b tdata %h tuser %h", n, tvalid, tdata, tuser);
        errors++;
      end
    end

    if (capture_status.done !== 1'b1) begin
      $display("FAIL capture not done after %0d frames", FRAMES - ARM_FRAME);
      errors++;
    end

    // READ BACK
    // Read data is valid only in the cycle after the request.
    for (int n = 0; n < READS; n++) begin
      capture_read.read = 1'b1;
      capture_read.frame = CAPTURE_FRAME_W'(n * 4);
      capture_read.word = CAPTURE_WORD_W'(n);
      @(negedge clk);
      capture_read = '0;
      if ($isunknown(capture_rdata)) begin
        $display("FAIL read %0d: unknown data %h", n, capture_rdata);
        errors++;
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end
endmodule
