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

  `include "tic_unit_pipe.svh"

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
    automatic longint unsigned v_max = (64'd1 << RADICAND_W) - 1;
    valid_in = 1'b0;
    radicand = '0;
    tag_in   = '0;
    seed_and_reset();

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
      idle_gap();
    end
    drain_and_check();
    $display("tic_sqrt_tb: %0d roots checked, %0d errors", checked, errors);
    finish_test();
  end

endmodule
