// Half square of a fine skew, e = (d * d + 2^14) >> 15, with the product registered.
module tic_esq
  import tic_pkg::*;
(
    input  logic  clk_i,
    input  skew_t skew_i,
    output esq_t  esq_o    // skew_i of the previous cycle
);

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

endmodule
