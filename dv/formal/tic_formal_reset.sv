// Reset of a proof top: low for the first edges, then never again.

// The proof starts with the synchronized reset low for RESET_CYCLES edges, as the reset wrapper gives
// it, so that the unreset history flops of the unit assertions are flushed.
module tic_formal_reset (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned RESET_CYCLES = 3;

  logic [1:0] start_count_q = '0;

  always_ff @(posedge clk_i) begin
    if (start_count_q != 2'(RESET_CYCLES)) begin
      start_count_q <= start_count_q + 1'b1;
    end
  end

  m_reset_first :
  assume property (@(posedge clk_i) rst_ni == (start_count_q == 2'(RESET_CYCLES)));

endmodule
