// Offset and gain correction of one sample in three register stages.
module tic_offgain_lane
  import tic_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,  // assertions only
    input  adc_t    sample_i,
    input  offset_t offset_i,  // same cycle as sample_i
    input  gain_t   gain_i,    // one cycle after sample_i
    output corr_t   corr_o
);

`ifndef SYNTHESIS
  `define TIC_OFFGAIN_LANE_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam int unsigned ROUND_BIT = GAIN_FRAC - 1;
  localparam int unsigned SCALED_W = GAIN_PROD_W - GAIN_FRAC;
  localparam int unsigned SUM_W = CORR_W + 1;

  typedef logic signed [GAIN_PROD_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  corr_t                      u_q;
  corr_t                      u_delay_q;
  product_t                   product;
  logic signed [SCALED_W-1:0] scaled_q;  // (u * g) >>> 18
  logic                       round_q;
  sum_t                       y;
  corr_t                      y_q;

  // OFFSET
  always_ff @(posedge clk_i) begin
    u_q <= (CORR_W'(sample_i) <<< IN_SHIFT) - CORR_W'(offset_i);
  end

  // GAIN PRODUCT
  assign product = product_t'(u_q) * product_t'(gain_i);

  always_ff @(posedge clk_i) begin
    scaled_q  <= product[GAIN_PROD_W-1:GAIN_FRAC];
    round_q   <= product[ROUND_BIT];
    u_delay_q <= u_q;
  end

  // ROUND AND ADD
  // The rounding bit enters as a carry, which gives (u * g + 2^17) >>> 18 without a second adder.
  assign y = SUM_W'(u_delay_q) + SUM_W'(scaled_q) + SUM_W'({1'b0, round_q});

  always_ff @(posedge clk_i) begin
    y_q <= y[CORR_W-1:0];
  end

  assign corr_o = y_q;

  logic unused_product;
  assign unused_product = ^product[ROUND_BIT-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every offset and gain in range keeps y inside 18 bits.
  `TIC_OFFGAIN_LANE_ASSERT(a_corr_in_range, y[CORR_W] == y[CORR_W-1])

  `undef TIC_OFFGAIN_LANE_ASSERT
`endif

endmodule
