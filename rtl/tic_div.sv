// Pipelined radix-4 divider, floor(num / den) with one operation accepted per cycle.
module tic_div
  import tic_pkg::*;
#(
    parameter int unsigned USER_W = 1  // side band that travels with the tag
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  div_req_t               req_i,
    input  logic      [USER_W-1:0] user_i,
    output div_resp_t              resp_o,  // req_i of DIV_LATENCY cycles before
    output logic      [USER_W-1:0] user_o
);

  localparam int unsigned DIGITS = DIV_QUO_W / 2;
  localparam int unsigned DIV_LATENCY = DIGITS + 1;
  localparam int unsigned TRIAL_W = DIV_DEN_W + 3;

  typedef logic [DIV_DEN_W-1:0] den_t;
  typedef logic [DIV_DEN_W+1:0] den3_t;
  typedef logic signed [TRIAL_W-1:0] trial_t;

  typedef struct packed {
    logic                 saturated;
    den_t                 den;
    den3_t                den3;       // 3 den
    den_t                 remainder;  // below den
    logic [DIV_QUO_W-1:0] bits;       // numerator bits not yet used, then quotient bits
    logic [DIV_TAG_W-1:0] tag;
    logic [USER_W-1:0]    user;
  } stage_t;

  logic   [DIGITS:0] valid_q;
  stage_t [DIGITS:0] stage_q;

  // PREPARE
  // A quotient of 2^26 or more shows as the high numerator bits reaching den, which also covers
  // den = 0. The remainder then starts from those bits, already below den.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= req_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0].saturated <= req_i.num[DIV_NUM_W-1:DIV_QUO_W] >= req_i.den;
    stage_q[0].den       <= req_i.den;
    stage_q[0].den3      <= (DIV_DEN_W + 2)'(req_i.den) + {req_i.den, 1'b0};
    stage_q[0].remainder <= den_t'(req_i.num[DIV_NUM_W-1:DIV_QUO_W]);
    stage_q[0].bits      <= req_i.num[DIV_QUO_W-1:0];
    stage_q[0].tag       <= req_i.tag;
    stage_q[0].user      <= user_i;
  end

  // DIGITS
  // Each stage shifts in two numerator bits and compares the partial remainder with den, 2 den and
  // 3 den in parallel, so one add sits in each stage.
  for (genvar i = 0; i < DIGITS; i++) begin : gen_digit
    logic [DIV_DEN_W+1:0] shifted;
    trial_t trial1;
    trial_t trial2;
    trial_t trial3;
    logic [1:0] digit;
    den_t remainder;

    assign shifted = {stage_q[i].remainder, stage_q[i].bits[DIV_QUO_W-1-:2]};
    assign trial1  = trial_t'(shifted) - trial_t'(stage_q[i].den);
    assign trial2  = trial_t'(shifted) - trial_t'({stage_q[i].den, 1'b0});
    assign trial3  = trial_t'(shifted) - trial_t'(stage_q[i].den3);

    tic_radix4_select #(
        .TRIAL_W(TRIAL_W),
        .REM_W  (DIV_DEN_W)
    ) u_select (
        .shifted_i  (den_t'(shifted)),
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
      stage_q[i+1].saturated <= stage_q[i].saturated;
      stage_q[i+1].den       <= stage_q[i].den;
      stage_q[i+1].den3      <= stage_q[i].den3;
      stage_q[i+1].remainder <= remainder;
      stage_q[i+1].bits      <= {stage_q[i].bits[DIV_QUO_W-3:0], digit};
      stage_q[i+1].tag       <= stage_q[i].tag;
      stage_q[i+1].user      <= stage_q[i].user;
    end
  end

  // RESPONSE
  always_comb begin
    resp_o           = '0;
    resp_o.valid     = valid_q[DIGITS];
    resp_o.saturated = stage_q[DIGITS].saturated;
    resp_o.quotient  = stage_q[DIGITS].saturated ? '1 : stage_q[DIGITS].bits;
    resp_o.tag       = stage_q[DIGITS].tag;
  end

  assign user_o = stage_q[DIGITS].user;

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_DIV_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  // Requests of the last DIV_LATENCY cycles
  typedef struct packed {
    logic                 valid;
    logic [DIV_TAG_W-1:0] tag;
  } issued_t;

  issued_t [DIV_LATENCY-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[DIV_LATENCY-2:0], issued_t'{valid: req_i.valid, tag: req_i.tag}};
    end
  end

  `TIC_DIV_ASSERT(a_request_known, !$isunknown(req_i.valid))
  `TIC_DIV_ASSERT(a_operands_known, req_i.valid |-> !$isunknown({req_i.num, req_i.den, req_i.tag}))
  `TIC_DIV_ASSERT(a_fixed_latency, resp_o.valid == issued_q[DIV_LATENCY-1].valid)
  `TIC_DIV_ASSERT(a_tag_kept, resp_o.valid |-> resp_o.tag == issued_q[DIV_LATENCY-1].tag)
  `TIC_DIV_ASSERT(
      a_remainder_below_den,
      valid_q[DIGITS] && !stage_q[DIGITS].saturated |-> stage_q[DIGITS].remainder < stage_q[DIGITS].den)

  `undef TIC_DIV_ASSERT
`endif

endmodule
