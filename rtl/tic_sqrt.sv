// Pipelined radix-4 integer square root, floor(sqrt(v)) with one operand accepted per cycle.
module tic_sqrt #(
    parameter  int unsigned RADICAND_W = 48,
    parameter  int unsigned TAG_W      = 8,
    localparam int unsigned ROOT_W     = RADICAND_W / 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic [RADICAND_W-1:0] radicand_i,
    input  logic [     TAG_W-1:0] tag_i,
    output logic                  valid_o,     // valid_i of SQRT_LATENCY cycles before
    output logic [    ROOT_W-1:0] root_o,
    output logic [     TAG_W-1:0] tag_o
);

  localparam int unsigned DIGITS = ROOT_W / 2;
  localparam int unsigned SQRT_LATENCY = DIGITS + 1;
  localparam int unsigned REM_W = ROOT_W + 2;  // remainder, at most 2 root
  localparam int unsigned TRIAL_W = REM_W + 5;

  typedef logic signed [TRIAL_W-1:0] trial_t;

  typedef struct packed {
    logic [REM_W-1:0]      remainder;  // radicand bits used so far less root squared
    logic [ROOT_W-1:0]     root;
    logic [RADICAND_W-1:0] bits;       // radicand bits not yet used, from the top
    logic [TAG_W-1:0]      tag;
  } stage_t;

  logic   [DIGITS:0] valid_q;
  stage_t [DIGITS:0] stage_q;

  // INPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0].remainder <= '0;
    stage_q[0].root      <= '0;
    stage_q[0].bits      <= radicand_i;
    stage_q[0].tag       <= tag_i;
  end

  // DIGITS
  // With root q so far, digit d takes (4q + d)^2 = 16 q^2 + 8 q d + d^2, so the three trials subtract
  // 8q + 1, 16q + 4 and 24q + 9 from the remainder with four radicand bits shifted in.
  for (genvar i = 0; i < DIGITS; i++) begin : gen_digit
    trial_t shifted;
    trial_t root8;
    trial_t trial1;
    trial_t trial2;
    trial_t trial3;
    logic [1:0] digit;
    logic [REM_W-1:0] remainder;

    assign shifted = trial_t'({stage_q[i].remainder, stage_q[i].bits[RADICAND_W-1-:4]});
    assign root8   = trial_t'({stage_q[i].root, 3'b000});
    assign trial1  = shifted - root8 - trial_t'(1);
    assign trial2  = shifted - (root8 <<< 1) - trial_t'(4);
    assign trial3  = shifted - (root8 <<< 1) - root8 - trial_t'(9);

    tic_radix4_select #(
        .TRIAL_W(TRIAL_W),
        .REM_W  (REM_W)
    ) u_select (
        .shifted_i  (REM_W'(shifted)),
        .trial1_i   (trial1),
        .trial2_i   (trial2),
        .trial3_i   (trial3),
        .digit_o    (digit),
        .remainder_o(remainder)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i+1] <= 1'b0;
      end else begin
        valid_q[i+1] <= valid_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      stage_q[i+1].remainder <= remainder;
      stage_q[i+1].root      <= {stage_q[i].root[ROOT_W-3:0], digit};
      stage_q[i+1].bits      <= {stage_q[i].bits[RADICAND_W-5:0], 4'b0000};
      stage_q[i+1].tag       <= stage_q[i].tag;
    end
  end

  // RESULT
  assign valid_o = valid_q[DIGITS];
  assign root_o  = stage_q[DIGITS].root;
  assign tag_o   = stage_q[DIGITS].tag;

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_SQRT_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  logic [SQRT_LATENCY-1:0] issued_q;  // valid_i of the last SQRT_LATENCY cycles

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[SQRT_LATENCY-2:0], valid_i};
    end
  end

  `TIC_SQRT_ASSERT(a_valid_known, !$isunknown(valid_i))
  `TIC_SQRT_ASSERT(a_radicand_known, valid_i |-> !$isunknown({radicand_i, tag_i}))
  `TIC_SQRT_ASSERT(a_fixed_latency, valid_o == issued_q[SQRT_LATENCY-1])
  `TIC_SQRT_ASSERT(a_remainder_bound,
                   valid_o |-> stage_q[DIGITS].remainder <= REM_W'({stage_q[DIGITS].root, 1'b0}))

  `undef TIC_SQRT_ASSERT
`endif

endmodule
