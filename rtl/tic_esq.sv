// Half square of a fine skew, e = (d * d + 2^14) >> 15, with the product registered.
module tic_esq
  import tic_pkg::*;
(
    input  logic  clk_i,
    input  skew_t skew_i,
    output esq_t  esq_o    // skew_i of the previous cycle
);

`ifndef SYNTHESIS
  `define TIC_ESQ_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) (prop));
`endif

  localparam int unsigned SQUARE_W = 2 * SKEW_W;
  localparam logic [SQUARE_W-1:0] HALF_LSB = 1 << (ESQ_SHIFT - 1);

  logic [SQUARE_W-1:0] square_q;

  // PRODUCT
  always_ff @(posedge clk_i) begin
    square_q <= skew_i * skew_i;
  end

  // ROUND HALF UP
  // The largest square is 2^30, so the rounded value fits ESQ_W bits after the shift.
  assign esq_o = ESQ_W'((square_q + HALF_LSB) >> ESQ_SHIFT);

  // ASSERTIONS
`ifndef SYNTHESIS
  // The expected value is registered outside the property, because a function call inside it is a
  // side effect to Verilator's coverage build. The unit has no reset, so the check starts with the
  // second edge.
  esq_t expected_q;

  always_ff @(posedge clk_i) begin
    expected_q <= skew_square(skew_i);
  end

  `TIC_ESQ_ASSERT(a_half_square, 1'b1 ##1 1'b1 |-> esq_o == expected_q)

  `undef TIC_ESQ_ASSERT
`endif

endmodule
