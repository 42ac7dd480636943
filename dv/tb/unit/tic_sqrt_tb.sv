// Unit testbench of the pipelined square root against a bit-serial root computed in the testbench.
module tic_sqrt_tb;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam int unsigned RANDOM_OPS = 200000;
  localparam int unsigned RADICAND_W = 48;
  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned TAG_W = 6;

  typedef struct {
    longint unsigned  radicand;
    longint unsigned  root;
    logic [TAG_W-1:0] tag;
  } expect_t;

  logic clk;
  logic rst_ni;
  logic valid_in;
  logic [RADICAND_W-1:0] radicand;
  logic [TAG_W-1:0] tag_in;
  logic valid_out;
  logic [ROOT_W-1:0] root;
  logic [TAG_W-1:0] tag_out;

  expect_t expected[$];
  int unsigned checked;
  int unsigned errors;

  function automatic void fail(string message);
    if (errors < 20) $display("ERROR: %s", message);
    errors++;
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  tic_sqrt #(
      .RADICAND_W(RADICAND_W),
      .TAG_W     (TAG_W)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .valid_i   (valid_in),
      .radicand_i(radicand),
      .tag_i     (tag_in),
      .valid_o   (valid_out),
      .root_o    (root),
      .tag_o     (tag_out)
  );

  // MODEL
  // Largest r with r^2 <= v, found bit by bit from the top and confirmed by the squares on both sides.
  function automatic longint unsigned model_root(longint unsigned v);
    longint unsigned r = 0;
    for (int b = ROOT_W - 1; b >= 0; b--) begin
      longint unsigned trial = r | (64'd1 << b);
      if (trial * trial <= v) r = trial;
    end
    if (r * r > v || (r + 1) * (r + 1) <= v) $fatal(1, "testbench root of %0d is wrong", v);
    return r;
  endfunction

  // STIMULUS
  function automatic longint unsigned random_bits(int unsigned width);
    int unsigned bits = $urandom_range(width, 0);
    longint unsigned value = {$urandom(), $urandom()};
    return bits == 0 ? 0 : value >> (64 - bits);
  endfunction

  task automatic issue(longint unsigned v);
    expect_t entry;
    entry.radicand = v;
    entry.root = model_root(v);
    entry.tag = TAG_W'($urandom());
    valid_in = 1'b1;
    radicand = RADICAND_W'(v);
    tag_in = entry.tag;
    expected.push_back(entry);
    @(posedge clk);
    #0.1ns;
    valid_in = 1'b0;
  endtask

  // CHECK
  initial
    forever begin
      @(posedge clk);
      if (rst_ni && valid_out) begin
        expect_t entry;
        if (expected.size() == 0) begin
          fail("root without a request");
        end else begin
          entry = expected.pop_front();
          if (64'(root) != entry.root || tag_out != entry.tag) begin
            fail($sformatf(
                 "v %0d: got root %0d tag %0h, expected %0d tag %0h",
                 entry.radicand,
                 root,
                 tag_out,
                 entry.root,
                 entry.tag
                 ));
          end
          checked++;
        end
      end
    end

  initial begin
    int unsigned seed;
    automatic longint unsigned v_max = (64'd1 << RADICAND_W) - 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    valid_in = 1'b0;
    radicand = '0;
    tag_in   = '0;
    rst_ni   = 1'b0;
    repeat (4) @(posedge clk);
    #0.1ns;
    rst_ni = 1'b1;
    @(posedge clk);
    #0.1ns;

    // Every value up to 2^12, and squares, their neighbours and the top of the range
    for (longint unsigned v = 0; v <= 4096; v++) issue(v);
    for (int unsigned i = 0; i < 4096; i++) begin
      automatic longint unsigned r = (i < 2048) ? 64'(i) : random_bits(ROOT_W);
      issue(r * r);
      if (r != 0) issue(r * r - 1);
      issue(r * r + 1);
      if ((r + 1) * (r + 1) - 1 <= v_max) issue((r + 1) * (r + 1) - 1);
    end
    issue(v_max);
    issue(v_max - 1);
    issue(64'd1 << (RADICAND_W - 1));

    for (int unsigned i = 0; i < RANDOM_OPS; i++) begin
      issue(random_bits(RADICAND_W));
      if ($urandom_range(7) == 0) begin
        repeat ($urandom_range(3)) @(posedge clk);
        #0.1ns;
      end
    end
    repeat (40) @(posedge clk);

    if (expected.size() != 0) begin
      fail($sformatf("%0d requests without a root", expected.size()));
    end
    if (checked < RANDOM_OPS) begin
      fail($sformatf("only %0d roots checked", checked));
    end
    $display("tic_sqrt_tb: %0d roots checked, %0d errors", checked, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
