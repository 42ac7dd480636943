// Fixed delay of the per-slot estimator input, one register stage per cycle.
module tic_est_delay #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 1,
    parameter bit          RESET  = 1'b1  // clear for control, none for sample data
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o   // data_i of STAGES cycles before
);

  if (STAGES == 0) begin : gen_stages_check
    $error("tic_est_delay needs at least one stage");
  end

  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  if (RESET) begin : gen_reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else begin
        stage_q[0] <= data_i;
        for (int unsigned stage = 1; stage < STAGES; stage++) begin
          stage_q[stage] <= stage_q[stage-1];
        end
      end
    end
  end else begin : gen_no_reset
    logic unused_reset;
    assign unused_reset = rst_ni;

    always_ff @(posedge clk_i) begin
      stage_q[0] <= data_i;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign data_o = stage_q[STAGES-1];

endmodule
