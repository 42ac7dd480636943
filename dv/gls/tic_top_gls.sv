// Gate-level replay of a top-level test on the synthesized top from an unknown start.
`timescale 1ns / 1ps
module tic_top_gls;
  import tic_pkg::*;

  localparam int unsigned TRIM_BITS = LANES * TRIM_W;
  localparam int unsigned PRINT_LIMIT = 20;

  logic clk = 1'b0;

  // INPUTS
  logic rst_n;
  logic in_valid;
  logic [LANES*ADC_W-1:0] in_sample;
  logic [LANES-1:0] in_ovr;
  logic frame_sync;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_AW-1:0] paddr;
  logic [APB_DW-1:0] pwdata;
  logic [APB_DW/8-1:0] pstrb;

  // OUTPUTS
  logic pready;
  logic [APB_DW-1:0] prdata;
  logic pslverr;
  logic tvalid;
  logic [TDATA_W-1:0] tdata;
  logic [TUSER_W-1:0] tuser;
  logic [TRIM_BITS-1:0] trim_code;
  logic trim_update;
  logic irq;

  // EXPECTED
  logic known;
  logic want_tvalid;
  logic [TUSER_W-1:0] want_tuser;
  logic [TDATA_W-1:0] want_tdata;
  logic want_trim_update;
  logic [TRIM_BITS-1:0] want_trim_code;
  logic want_irq;
  logic want_pready;
  logic complete;
  logic pslverr_known;
  logic want_pslverr;
  logic prdata_known;
  logic [APB_DW-1:0] want_prdata;

  longint edge_count = 0;
  longint checks = 0;
  longint errors = 0;
  longint beats = 0;
  longint transfers = 0;
  longint strobes = 0;
  longint in_reset = 0;
  longint after_reset = 0;

  // The half period only sets the order of events, because the cells carry no delays
  always #1.176 clk = ~clk;

  tic_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid),
      .in_sample_i    (in_sample),
      .in_ovr_i       (in_ovr),
      .frame_sync_i   (frame_sync),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b000),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .trim_code_o    (trim_code),
      .trim_update_o  (trim_update),
      .irq_o          (irq)
  );

  task automatic fail(input string what, input logic [127:0] want, input logic [127:0] seen);
    errors++;
    if (errors <= PRINT_LIMIT) begin
      $display("MISMATCH edge %0d %s: expected %h seen %h", edge_count, what, want, seen);
    end
    if (errors == PRINT_LIMIT) $display("further mismatches are counted, not printed");
  endtask

  // CONTROL OUTPUTS KNOWN
  // Each output is tested on its own, because Icarus can report a wide concatenation as unknown
  // when none of its bits is.
  task automatic check_known();
    checks++;
    if ($isunknown(tvalid)) fail("unknown m_axis_tvalid_o", 'x, 128'(tvalid));
    if ($isunknown(tuser)) fail("unknown m_axis_tuser_o", 'x, 128'(tuser));
    if ($isunknown(trim_update)) fail("unknown trim_update_o", 'x, 128'(trim_update));
    if ($isunknown(trim_code)) fail("unknown trim_code_o", 'x, 128'(trim_code));
    if ($isunknown(irq)) fail("unknown irq_o", 'x, 128'(irq));
    if ($isunknown(pready)) fail("unknown pready_o", 'x, 128'(pready));
    if ($isunknown(pslverr)) fail("unknown pslverr_o", 'x, 128'(pslverr));
  endtask

  // MODEL OUTPUTS
  // The same rules as the scoreboard: PREADY in access phases, PRDATA zero while PREADY is low,
  // and the response of a completing transfer where the model knows it.
  task automatic check_expected();
    checks++;
    if (tvalid !== want_tvalid) fail("m_axis_tvalid_o", 128'(want_tvalid), 128'(tvalid));
    if (tdata !== want_tdata) fail("m_axis_tdata_o", 128'(want_tdata), 128'(tdata));
    if (tuser !== want_tuser) fail("m_axis_tuser_o", 128'(want_tuser), 128'(tuser));
    if (trim_code !== want_trim_code) fail("trim_code_o", 128'(want_trim_code), 128'(trim_code));
    if (trim_update !== want_trim_update) begin
      fail("trim_update_o", 128'(want_trim_update), 128'(trim_update));
    end
    if (irq !== want_irq) fail("irq_o", 128'(want_irq), 128'(irq));
    if (psel && penable && pready !== want_pready) begin
      fail("pready_o", 128'(want_pready), 128'(pready));
    end
    if (pready !== 1'b1 && prdata !== '0) fail("prdata_o while not ready", '0, 128'(prdata));
    if (complete) begin
      transfers++;
      if (pslverr_known && pslverr !== want_pslverr) begin
        fail($sformatf("pslverr_o at 0x%04h", paddr), 128'(want_pslverr), 128'(pslverr));
      end
      if (prdata_known && prdata !== want_prdata) begin
        fail($sformatf("prdata_o at 0x%04h", paddr), 128'(want_prdata), 128'(prdata));
      end
    end
    if (want_tvalid) beats++;
    if (want_trim_update) strobes++;
  endtask

  initial begin
    string dir;
    int stimulus;
    int expected;
    int got_stimulus;
    int got_expected;
    if (!$value$plusargs("GLS_DIR=%s", dir)) dir = "build/gls/top";
    stimulus = $fopen({dir, "/stimulus.txt"}, "r");
    expected = $fopen({dir, "/expected.txt"}, "r");
    if (stimulus == 0 || expected == 0) begin
      $display("TEST FAILED: no stimulus or expected file in %s", dir);
      $finish;
    end

    // REPLAY
    // Inputs of edge e are applied half a period before it and the outputs are checked just before
    // it, where the testbench of the RTL samples them.
    forever begin
      got_stimulus = $fscanf(
          stimulus,
          "%h %h %h %h %h %h %h %h %h %h %h\n",
          rst_n,
          in_valid,
          frame_sync,
          in_ovr,
          in_sample,
          psel,
          penable,
          pwrite,
          paddr,
          pwdata,
          pstrb
      );
      got_expected = $fscanf(
          expected,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          known,
          want_tvalid,
          want_tuser,
          want_tdata,
          want_trim_update,
          want_trim_code,
          want_irq,
          want_pready,
          complete,
          pslverr_known,
          want_pslverr,
          prdata_known,
          want_prdata
      );
      if (got_stimulus != 11 || got_expected != 13) break;
      #1.1;
      if (rst_n === 1'b0) in_reset++;
      else if (in_reset > 0) after_reset++;
      if (in_reset > 0) check_known();
      if (known) check_expected();
      @(negedge clk);
      edge_count++;
    end
    if (!$feof(stimulus) || !$feof(expected)) begin
      $display("MISMATCH unreadable line %0d of the stimulus or expected file", edge_count);
      errors++;
    end

    $display("%0d edges (%0d in reset, %0d after), %0d checks, %0d valid beats, %0d transfers",
             edge_count, in_reset, after_reset, checks, beats, transfers);
    $display("%0d trim strobes, %0d mismatches", strobes, errors);
    if (errors == 0 && in_reset > 0 && after_reset > 0 && beats > 0 && transfers > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end
endmodule
