// CLOCK, CHECKS AND VERDICT
// Included inside a testbench module that declares clk, HALF_PERIOD, WATCHDOG, edge_count, checks
// and errors.

initial begin
  clk = 1'b0;
  forever #(HALF_PERIOD) clk = ~clk;
end

always @(posedge clk) edge_count <= edge_count + 1;

task automatic check(input bit condition, input string what);
  checks++;
  if (!condition) begin
    if (errors < 40) $display("ERROR at edge %0d: %s", edge_count, what);
    errors++;
  end
endtask

task automatic finish_test();
  $display("%0d checks", checks);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED with %0d errors", errors);
  $finish;
endtask

// Ends a hung test
initial begin
  #(WATCHDOG);
  $display("ERROR: watchdog");
  $fatal(1, "watchdog");
end
