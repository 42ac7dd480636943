// Held pairs of a trim event, one lane per cycle through one multiplier and one squarer.
module tic_trim_prep
  import tic_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    load_i,   // take the bases and code deltas
    input  logic                    start_i,  // take the steps and start, dropping lanes in flight
    input  event_base_t [LANES-1:0] base_i,
    input  trim_delta_t [LANES-1:0] delta_i,
    input  trim_step_t  [LANES-1:0] step_i,
    output skew_t       [LANES-1:0] skew_o,   // d' = clamp(base - delta * step)
    output esq_t        [LANES-1:0] esq_o,    // e' = d'^2 / 2
    output logic                    done_o    // every lane's pair is held
);

`ifndef SYNTHESIS
  `define TIC_TRIM_PREP_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  // Lane 0 of the operand registers is the multiplier's input, and every result enters at the top
  // lane of its register, so after LANES shifts lane l holds the pair of lane l. The first pair is
  // ready five edges after the start and the last LANES + 4 edges after it. The bases and code
  // deltas can be loaded a cycle ahead of the start, and they hold until it.
  localparam int unsigned PRODUCT_W = TRIM_W + 1 + STEP_W + 1;  // delta times signed step
  localparam int unsigned DIFF_W = PRODUCT_W + 1;
  localparam int unsigned ISSUE_W = $clog2(LANES + 1);
  localparam logic [ISSUE_W-1:0] COUNT_ALL = ISSUE_W'(LANES);
  localparam logic signed [DIFF_W-1:0] DIFF_MAX = DIFF_W'(SKEW_MAX);
  localparam logic signed [DIFF_W-1:0] DIFF_MIN = DIFF_W'(SKEW_MIN);

  typedef logic signed [STEP_W:0] step_signed_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // Operands
  event_base_t [  LANES-1:0] base_q;
  trim_delta_t [  LANES-1:0] delta_q;
  trim_step_t  [  LANES-1:0] step_q;
  logic        [ISSUE_W-1:0] issue_q;  // lanes still to enter the multiplier

  // Pipeline
  product_t                  product_q;
  event_base_t               product_base_q;
  logic                      product_valid_q;
  diff_t                     moved;
  skew_t                     clamped;
  skew_t       [  LANES-1:0] skew_q;
  logic                      skew_valid_q;
  esq_t                      square_esq;
  logic                      square_valid_q;
  esq_t        [  LANES-1:0] esq_q;
  logic        [ISSUE_W-1:0] done_count_q;

  // OPERANDS
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      base_q  <= base_i;
      delta_q <= delta_i;
    end else if (issue_q != '0 && !start_i) begin
      base_q  <= {event_base_t'(0), base_q[LANES-1:1]};
      delta_q <= {trim_delta_t'(0), delta_q[LANES-1:1]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      step_q <= step_i;
    end else if (issue_q != '0) begin
      step_q <= {trim_step_t'(0), step_q[LANES-1:1]};
    end
  end

  // MULTIPLY
  always_ff @(posedge clk_i) begin
    product_q      <= product_t'(delta_q[0]) * product_t'(step_signed_t'({1'b0, step_q[0]}));
    product_base_q <= base_q[0];
  end

  // SUBTRACT AND CLAMP
  assign moved = diff_t'(product_base_q) - diff_t'(product_q);

  always_comb begin
    if (moved > DIFF_MAX) begin
      clamped = SKEW_MAX;
    end else if (moved < DIFF_MIN) begin
      clamped = SKEW_MIN;
    end else begin
      clamped = skew_t'(moved);
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      skew_q <= {clamped, skew_q[LANES-1:1]};
    end
  end

  // SQUARE AND ROUND
  tic_esq u_esq (
      .clk_i (clk_i),
      .skew_i(skew_q[LANES-1]),
      .esq_o (square_esq)
  );

  always_ff @(posedge clk_i) begin
    if (square_valid_q) begin
      esq_q <= {square_esq, esq_q[LANES-1:1]};
    end
  end

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q         <= '0;
      product_valid_q <= 1'b0;
      skew_valid_q    <= 1'b0;
      square_valid_q  <= 1'b0;
      done_count_q    <= '0;
    end else if (start_i) begin
      issue_q         <= COUNT_ALL;
      product_valid_q <= 1'b0;
      skew_valid_q    <= 1'b0;
      square_valid_q  <= 1'b0;
      done_count_q    <= '0;
    end else begin
      issue_q         <= issue_q - ISSUE_W'(issue_q != '0);
      product_valid_q <= issue_q != '0;
      skew_valid_q    <= product_valid_q;
      square_valid_q  <= skew_valid_q;
      done_count_q    <= done_count_q + ISSUE_W'(square_valid_q);
    end
  end

  assign skew_o = skew_q;
  assign esq_o  = esq_q;
  assign done_o = done_count_q == COUNT_ALL;

  // ASSERTIONS
`ifndef SYNTHESIS
  esq_t top_esq_expected;  // e' of the top lane from its d'

  assign top_esq_expected = skew_square(skew_q[LANES-1]);

  `TIC_TRIM_PREP_ASSERT(a_lanes_in_order, done_count_q <= COUNT_ALL && issue_q <= COUNT_ALL)
  `TIC_TRIM_PREP_ASSERT(a_one_pass, start_i ##1 !start_i [* (LANES + 3)] |=> done_o)
  `TIC_TRIM_PREP_ASSERT(a_pair_consistent, done_o |-> esq_q[LANES-1] == top_esq_expected)
  `TIC_TRIM_PREP_ASSERT(a_valid_known, !$isunknown({product_valid_q, skew_valid_q, square_valid_q}))
  `TIC_TRIM_PREP_ASSERT(a_counts_known, !$isunknown({issue_q, done_count_q}))

  `undef TIC_TRIM_PREP_ASSERT
`endif

endmodule
