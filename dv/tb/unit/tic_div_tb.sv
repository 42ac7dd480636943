// Unit testbench of the pipelined divider against 64-bit integer division.
module tic_div_tb;
  import tic_pkg::*;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam int unsigned RANDOM_OPS = 200000;
  localparam int unsigned USER_W = 3;

  typedef struct {
    longint unsigned quotient;
    bit saturated;
    logic [DIV_TAG_W-1:0] tag;
    logic [USER_W-1:0] user;
    longint unsigned num;
    longint unsigned den;
  } expect_t;

  logic clk;
  logic rst_ni;
  div_req_t req;
  logic [USER_W-1:0] user_in;
  div_resp_t resp;
  logic [USER_W-1:0] user_out;

  expect_t expected[$];
  int unsigned checked;
  int unsigned errors;

  int unsigned saturations;

  `include "tic_unit_pipe.svh"

tic_div #(
      .USER_W(USER_W)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .req_i (req),
      .user_i(user_in),
      .resp_o(resp),
      .user_o(user_out)
  );

  // MODEL
  function automatic expect_t model(longint unsigned num, longint unsigned den);
    expect_t result;
    result.num = num;
    result.den = den;
    if (den == 0 || num / den >= 64'd1 << DIV_QUO_W) begin
      result.saturated = 1'b1;
      result.quotient  = (64'd1 << DIV_QUO_W) - 1;
    end else begin
      result.saturated = 1'b0;
      result.quotient  = num / den;
    end
    return result;
  endfunction

  // STIMULUS
  task automatic issue(longint unsigned num, longint unsigned den);
    expect_t entry = model(num, den);
    req.valid = 1'b1;
    req.num = DIV_NUM_W'(num);
    req.den = DIV_DEN_W'(den);
    req.tag = DIV_TAG_W'($urandom());
    user_in = USER_W'($urandom());
    entry.tag = req.tag;
    entry.user = user_in;
    expected.push_back(entry);
    @(posedge clk);
    #0.1ns;
    req.valid = 1'b0;
  endtask

  task automatic corners();
    longint unsigned dens[$] = '{
        0,
        1,
        2,
        3,
        4,
        5,
        7,
        255,
        1888,
        2097,
        65535,
        64'hffff_ffff,
        64'h8000_0000,
        64'h7fff_ffff,
        64'h1_0000
    };
    longint unsigned num_max = (64'd1 << DIV_NUM_W) - 1;
    foreach (dens[i]) begin
      longint unsigned den = dens[i];
      longint unsigned limit = den << DIV_QUO_W;
      issue(0, den);
      issue(1, den);
      issue(num_max, den);
      if (den != 0) begin
        issue(den - 1, den);
        issue(den, den);
        issue(den + 1, den);
        issue(limit - 1, den);
        issue(limit - den, den);
        issue(limit - den - 1, den);
        if (limit <= num_max) issue(limit, den);
        if (limit + 1 <= num_max) issue(limit + 1, den);
      end
    end
  endtask

  // CHECK
  initial
    forever begin
      @(posedge clk);
      if (rst_ni && resp.valid) begin
        expect_t entry;
        if (expected.size() == 0) begin
          fail("response without a request");
        end else begin
          entry = expected.pop_front();
          if (resp.quotient != DIV_QUO_W'(entry.quotient) || resp.saturated != entry.saturated ||
            resp.tag != entry.tag || user_out != entry.user) begin
            fail($sformatf(
                 "num %0d den %0d: got q %0d sat %0b tag %0h user %0h, expected q %0d sat %0b tag %0h user %0h",
                 entry.num,
                 entry.den,
                 resp.quotient,
                 resp.saturated,
                 resp.tag,
                 user_out,
                 entry.quotient,
                 entry.saturated,
                 entry.tag,
                 entry.user
                 ));
          end
          saturations += int'(entry.saturated);
          checked++;
        end
      end
    end

  initial begin
    req     = '0;
    user_in = '0;
    seed_and_reset();

    corners();
    for (int unsigned i = 0; i < RANDOM_OPS; i++) begin
      automatic longint unsigned den = random_bits(DIV_DEN_W);
      automatic longint unsigned num;
      // Half of the numerators are drawn below den x 2^26, where the quotient is exact.
      if (i % 2 == 0 && den != 0) begin
        num = {$urandom(), $urandom()} % (den << DIV_QUO_W);
      end else begin
        num = random_bits(DIV_NUM_W);
      end
      issue(num, den);
      idle_gap();
    end
    drain_and_check();
    $display("tic_div_tb: %0d operations checked, %0d saturated, %0d errors", checked, saturations,
             errors);
    finish_test();
  end

endmodule
