// First and second derivative of one lane from its nine-sample window.
module tic_fd_fir
  import tic_pkg::*;
  import tic_fir_pkg::*;
(
    input  logic                  clk_i,
    input  corr_t [2*FIR_REACH:0] window_i,  // y[t-4] in 0 to y[t+4] in 8
    output d1_t                   d1_o,
    output d2_t                   d2_o,
    output corr_t                 centre_o   // y[t], aligned with d1_o and d2_o
);

  localparam int unsigned PAIR_W = CORR_W + 1;
  localparam int unsigned D1_SHIFT = FIR_COEF_FRAC - D1_FRAC;
  localparam int unsigned D2_SHIFT = FIR_COEF_FRAC - D2_FRAC;
  localparam int unsigned D1_ACC_W = D1_W + D1_SHIFT;
  localparam int unsigned D2_ACC_W = D2_W + D2_SHIFT;
  localparam int unsigned TREE_ACC_W = D2_ACC_W > D1_ACC_W ? D2_ACC_W : D1_ACC_W;
  localparam int unsigned DIGITS = 18;  // enough for any coefficient below 2^16 in magnitude

  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [TREE_ACC_W-1:0] tree_acc_t;
  typedef logic signed [D1_ACC_W-1:0] d1_acc_t;
  typedef logic signed [D2_ACC_W-1:0] d2_acc_t;
  typedef logic [DIGITS-1:0] digits_t;

  // Evaluated for localparams only
  // verilator coverage_off
  // Canonical signed digit masks of a constant, for its added or its subtracted powers of two
  function automatic digits_t csd_mask(input int value, input logic subtracted);
    int rest;
    digits_t mask;
    rest = value;
    mask = '0;
    for (int unsigned position = 0; position < DIGITS; position++) begin
      if (rest[0]) begin
        mask[position] = rest[1] == subtracted;
        rest = rest[1] ? rest + 1 : rest - 1;
      end
      rest = rest >>> 1;
    end
    return mask;
  endfunction
  // verilator coverage_on

  function automatic tree_acc_t shift_add(input pair_t value, input digits_t plus,
                                          input digits_t minus);
    tree_acc_t sum;
    sum = '0;
    for (int unsigned position = 0; position < DIGITS; position++) begin
      if (plus[position]) begin
        sum = sum + (tree_acc_t'(value) <<< position);
      end
      if (minus[position]) begin
        sum = sum - (tree_acc_t'(value) <<< position);
      end
    end
    return sum;
  endfunction

  if (FIR_PAIRS != FIR_REACH || FIR_FRAC != FIR_COEF_FRAC) begin : gen_table_mismatch
    $error("tic_fir_pkg does not match the FIR reach or coefficient format of tic_pkg");
  end

  localparam digits_t D2_CENTRE_PLUS = csd_mask(D2_CENTRE, 1'b0);
  localparam digits_t D2_CENTRE_MINUS = csd_mask(D2_CENTRE, 1'b1);

  pair_t   [FIR_REACH-1:0] diff_q;
  pair_t   [FIR_REACH-1:0] sum_q;
  corr_t                   centre_q;
  d1_acc_t [FIR_REACH-1:0] d1_term;
  d2_acc_t [FIR_REACH-1:0] d2_term;
  d2_acc_t                 d2_centre;
  d1_acc_t [FIR_REACH-1:0] d1_term_q;
  d2_acc_t [FIR_REACH-1:0] d2_term_q;
  d2_acc_t                 d2_centre_q;
  corr_t                   centre_term_q;
  d1_acc_t                 d1_sum;
  d2_acc_t                 d2_sum;
  d1_t                     d1_q;
  d2_t                     d2_q;
  corr_t                   centre_out_q;

  // PAIRS
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 1; k <= FIR_REACH; k++) begin
      diff_q[k-1] <= PAIR_W'(window_i[FIR_REACH+k]) - PAIR_W'(window_i[FIR_REACH-k]);
      sum_q[k-1]  <= PAIR_W'(window_i[FIR_REACH+k]) + PAIR_W'(window_i[FIR_REACH-k]);
    end
    centre_q <= window_i[FIR_REACH];
  end

  // TAP PRODUCTS
  // Sums wrap at the accumulator width. Only the final sum needs to fit, and it always does.
  for (genvar k = 0; k < FIR_REACH; k++) begin : gen_tap
    localparam digits_t D1_PLUS = csd_mask(D1_COEF[k], 1'b0);
    localparam digits_t D1_MINUS = csd_mask(D1_COEF[k], 1'b1);
    localparam digits_t D2_PLUS = csd_mask(D2_COEF[k], 1'b0);
    localparam digits_t D2_MINUS = csd_mask(D2_COEF[k], 1'b1);

    assign d1_term[k] = D1_ACC_W'(shift_add(diff_q[k], D1_PLUS, D1_MINUS));
    assign d2_term[k] = D2_ACC_W'(shift_add(sum_q[k], D2_PLUS, D2_MINUS));
  end

  assign d2_centre = D2_ACC_W'(shift_add(PAIR_W'(centre_q), D2_CENTRE_PLUS, D2_CENTRE_MINUS));

  always_ff @(posedge clk_i) begin
    d1_term_q     <= d1_term;
    d2_term_q     <= d2_term;
    d2_centre_q   <= d2_centre;
    centre_term_q <= centre_q;
  end

  // SUM AND ROUND
  always_comb begin
    d1_sum = d1_acc_t'(1) <<< (D1_SHIFT - 1);
    d2_sum = (d2_acc_t'(1) <<< (D2_SHIFT - 1)) + d2_centre_q;
    for (int unsigned k = 0; k < FIR_REACH; k++) begin
      d1_sum = d1_sum + d1_term_q[k];
      d2_sum = d2_sum + d2_term_q[k];
    end
  end

  always_ff @(posedge clk_i) begin
    d1_q         <= d1_t'(d1_sum >>> D1_SHIFT);
    d2_q         <= d2_t'(d2_sum >>> D2_SHIFT);
    centre_out_q <= centre_term_q;
  end

  assign d1_o     = d1_q;
  assign d2_o     = d2_q;
  assign centre_o = centre_out_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_FD_FIR_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) (prop));

  // The shift-add trees must equal plain products by the coefficients.
  for (genvar k = 0; k < FIR_REACH; k++) begin : gen_tap_check
    `TIC_FD_FIR_ASSERT(a_d1_tap,
                       d1_term[k] == D1_ACC_W'(longint'(D1_COEF[k]) * longint'(diff_q[k])))
    `TIC_FD_FIR_ASSERT(a_d2_tap, d2_term[k] == D2_ACC_W'(longint'(D2_COEF[k]) * longint'(sum_q[k])))
  end

  `TIC_FD_FIR_ASSERT(a_d2_centre, d2_centre == D2_ACC_W'(longint'(D2_CENTRE) * longint'(centre_q)))

  `undef TIC_FD_FIR_ASSERT
`endif

endmodule
