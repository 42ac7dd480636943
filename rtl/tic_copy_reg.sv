// Register kept apart from its logical copies through synthesis.

// Synthesis merges registers with the same input, which would undo a copy made to split a
// high-fanout net. The module keeps its own hierarchy, so each instance stays a register.
(* keep_hierarchy *)
module tic_copy_reg #(
    parameter type T = logic,
    parameter T RESET = T'(0)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  T     d_i,
    output T     q_o
);

  T value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= RESET;
    end else begin
      value_q <= d_i;
    end
  end

  assign q_o = value_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_COPY_REG_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`ifndef FORMAL
  `TIC_COPY_REG_ASSERT(a_value_known, !$isunknown(value_q))
`endif

  `undef TIC_COPY_REG_ASSERT
`endif

endmodule
