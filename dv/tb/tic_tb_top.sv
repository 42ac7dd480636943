module tic_tb_top;
  import tic_pkg::*;

  localparam realtime HalfPeriod = 1.176ns;  // 425 MHz frame clock

  logic clk;
  int unsigned watchdog_cycles;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  tic_tb_if tb_if (.clk(clk));

  // DUT
  tic_top u_dut (
      .clk_i          (clk),
      .rst_ni         (tb_if.rst_ni),
      .in_valid_i     (tb_if.in_valid),
      .in_sample_i    (tb_if.in_sample),
      .in_ovr_i       (tb_if.in_ovr),
      .frame_sync_i   (tb_if.frame_sync),
      .psel_i         (tb_if.psel),
      .penable_i      (tb_if.penable),
      .pwrite_i       (tb_if.pwrite),
      .paddr_i        (tb_if.paddr),
      .pwdata_i       (tb_if.pwdata),
      .pstrb_i        (tb_if.pstrb),
      .pprot_i        (tb_if.pprot),
      .pready_o       (tb_if.pready),
      .prdata_o       (tb_if.prdata),
      .pslverr_o      (tb_if.pslverr),
      .m_axis_tvalid_o(tb_if.tvalid),
      .m_axis_tdata_o (tb_if.tdata),
      .m_axis_tuser_o (tb_if.tuser),
      .trim_code_o    (tb_if.trim_code),
      .trim_update_o  (tb_if.trim_update),
      .irq_o          (tb_if.irq)
  );

  // POWER-ON RESET
  // Reset is asserted by a falling edge before the first clock edge. Held low from time zero, it
  // would leave the asynchronously reset flops at their random initial values until that edge.
  initial begin
    tb_if.rst_ni = 1'b1;
    #(HalfPeriod / 4) tb_if.rst_ni = 1'b0;
  end

  // TEST
  initial begin
    tic_tests_pkg::run_test(tb_if);
    $finish;
  end

  // Last-resort limit behind the tests' own watchdogs (+WATCHDOG=<cycles>, 0 turns it off)
  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 50_000_000;
    if (watchdog_cycles != 0) begin
      repeat (watchdog_cycles) @(posedge clk);
      $fatal(1, "testbench watchdog: %0d cycles", watchdog_cycles);
    end
  end

endmodule
