// Reset synchronizer with asynchronous assertion and synchronous release.
module tic_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] sync_q;

  // SYNCHRONIZER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_RST_SYNC_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) (prop));

  `TIC_RST_SYNC_ASSERT(a_assert_at_once, !rst_ni |-> !rst_no)

  // A release in the same time step as a clock edge can be taken by that edge, so the check
  // allows one edge less than the chain length.
  `TIC_RST_SYNC_ASSERT(a_release_after_stages, $rose(rst_no) |-> $past(rst_ni, STAGES - 1))

  `undef TIC_RST_SYNC_ASSERT
`endif

endmodule
