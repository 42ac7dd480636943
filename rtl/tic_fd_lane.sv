// Second-order Taylor skew correction of one lane from its derivatives.
module tic_fd_lane
  import tic_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,    // assertions only
    input  d1_t     d1_i,
    input  d2_t     d2_i,
    input  corr_t   centre_i,  // y[t]
    input  skew_t   skew_i,    // clamped d, same cycle as d1_i
    input  esq_t    esq_i,
    output sample_t sample_o
);

  localparam int unsigned SLOPE_W = SKEW_W + D1_W;
  localparam int unsigned CURVE_W = ESQ_W + 1 + D2_W;
  localparam int unsigned SLOPE_SHIFT = TERM_FRAC - SKEW_FRAC - D1_FRAC;
  localparam int unsigned ROUND_BIT = TERM_FRAC - 1;
  localparam int unsigned SCALED_W = TERM_W - TERM_FRAC;
  localparam int unsigned SUM_W = CORR_W + 1;
  localparam sample_t SAMPLE_HIGH = sample_t'(2 ** (SAMPLE_W - 1) - 1);
  localparam sample_t SAMPLE_LOW = sample_t'(-(2 ** (SAMPLE_W - 1)));

  typedef logic signed [SLOPE_W-1:0] slope_t;
  typedef logic signed [CURVE_W-1:0] curve_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  slope_t                     slope_q;  // d D1 at 2^-24
  curve_t                     curve_q;  // e D2 at 2^-26
  corr_t                      centre_product_q;
  term_t                      term;
  logic signed [SCALED_W-1:0] scaled_q;  // s >>> 26
  logic                       round_q;
  corr_t                      centre_term_q;
  sum_t                       sum;
  sample_t                    sample_q;

  // PRODUCTS
  always_ff @(posedge clk_i) begin
    slope_q          <= slope_t'(skew_i) * slope_t'(d1_i);
    curve_q          <= curve_t'($signed({1'b0, esq_i})) * curve_t'(d2_i);
    centre_product_q <= centre_i;
  end

  // SUM
  assign term = TERM_W'(curve_q) - (TERM_W'(slope_q) <<< SLOPE_SHIFT);

  always_ff @(posedge clk_i) begin
    scaled_q      <= SCALED_W'(term >>> TERM_FRAC);
    round_q       <= term[ROUND_BIT];
    centre_term_q <= centre_product_q;
  end

  // ROUND AND SATURATE
  // The rounding bit enters as a carry, which gives (s + 2^25) >>> 26 without a second adder.
  assign sum = SUM_W'(centre_term_q) + SUM_W'(scaled_q) + SUM_W'({1'b0, round_q});

  always_ff @(posedge clk_i) begin
    sample_q <= sum > SUM_W'(SAMPLE_HIGH) ? SAMPLE_HIGH :
        sum < SUM_W'(SAMPLE_LOW) ? SAMPLE_LOW : sample_t'(sum);
  end

  assign sample_o = sample_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_FD_LANE_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `TIC_FD_LANE_ASSERT(a_skew_clamped, skew_i >= SKEW_MIN && skew_i <= SKEW_MAX)

  `undef TIC_FD_LANE_ASSERT
`endif

endmodule
