// CLOCK, RESET AND VERDICT OF A PIPELINED OPERATOR
// Included inside a testbench module that declares clk, rst_ni, HALF_PERIOD, RANDOM_OPS, the queue
// expected of requests in flight, and the checked and errors counters.

initial begin
  clk = 1'b0;
  forever #(HALF_PERIOD) clk = ~clk;
end

function automatic void fail(string message);
  if (errors < 20) $display("ERROR: %s", message);
  errors++;
endfunction

// Zero to width random low bits, so that small operands are as common as large ones
function automatic longint unsigned random_bits(int unsigned width);
  int unsigned bits = $urandom_range(width, 0);
  longint unsigned value = {$urandom(), $urandom()};
  return bits == 0 ? 0 : value >> (64 - bits);
endfunction

// Seeds the calling process, then holds reset for four cycles. Inputs are set idle beforehand.
task automatic seed_and_reset();
  int unsigned seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  rst_ni = 1'b0;
  repeat (4) @(posedge clk);
  #0.1ns;
  rst_ni = 1'b1;
  @(posedge clk);
  #0.1ns;
endtask

// Zero to three idle cycles after one request in eight
task automatic idle_gap();
  if ($urandom_range(7) == 0) begin
    repeat ($urandom_range(3)) @(posedge clk);
    #0.1ns;
  end
endtask

// Lets the pipeline drain and checks that every request had its result
task automatic drain_and_check();
  repeat (40) @(posedge clk);
  if (expected.size() != 0) begin
    fail($sformatf("%0d requests without a result", expected.size()));
  end
  if (checked < RANDOM_OPS) begin
    fail($sformatf("only %0d results checked", checked));
  end
endtask

task automatic finish_test();
  if (errors == 0) $display("PASS");
  else $display("FAIL");
  $finish;
endtask
