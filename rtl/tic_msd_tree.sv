// Pipelined per-slot sum of one term over the lanes of each group.
module tic_msd_tree
  import tic_pkg::*;
#(
    parameter int unsigned IN_W   = DIFF_SQ_W,
    parameter int unsigned STAGES = LANE_W     // register stages, at least LANE_W
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic  [ LANES-1:0][       IN_W-1:0] term_i,
    input  mode_e                               mode_i,
    output logic  [GROUPS-1:0][IN_W+LANE_W-1:0] sum_o    // STAGES cycles after term_i
);

`ifndef SYNTHESIS
  `define TIC_MSD_TREE_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  localparam int unsigned HALF_LEVELS = LANE_W - 1;
  localparam int unsigned OUT_W = IN_W + LANE_W;
  localparam int unsigned HALF_W = IN_W + HALF_LEVELS;
  localparam int PAD = int'(STAGES) - int'(LANE_W);

  if (STAGES < LANE_W) begin : gen_stages_check
    $error("tic_msd_tree needs at least LANE_W stages");
  end

  mode_e [HALF_LEVELS-1:0] mode_q;  // beside each level of the half trees

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= {HALF_LEVELS{MODE_SINGLE}};
    end else begin
      mode_q[0] <= mode_i;
      for (int unsigned level = 1; level < HALF_LEVELS; level++) begin
        mode_q[level] <= mode_q[level-1];
      end
    end
  end

  // HALF TREES
  // Pairs never straddle the middle lane, so the last level holds the sum of each half.
  for (genvar level = 0; level <= HALF_LEVELS; level++) begin : gen_level
    localparam int unsigned NODES = LANES >> level;
    localparam int unsigned NODE_W = IN_W + level;

    logic [NODES-1:0][NODE_W-1:0] node;

    if (level == 0) begin : gen_leaf
      assign node = term_i;
    end else begin : gen_add
      logic [NODES-1:0][NODE_W-1:0] node_q;

      always_ff @(posedge clk_i) begin
        for (int unsigned index = 0; index < NODES; index++) begin
          node_q[index] <= NODE_W'(gen_level[level-1].node[2*index]) +
              NODE_W'(gen_level[level-1].node[2*index+1]);
        end
      end

      assign node = node_q;
    end
  end

  // GROUP SUMS
  logic [GROUPS-1:0][HALF_W-1:0] half;
  logic [GROUPS-1:0][ OUT_W-1:0] group_q;

  assign half = gen_level[HALF_LEVELS].node;

  always_ff @(posedge clk_i) begin
    if (mode_q[HALF_LEVELS-1] == MODE_SINGLE) begin
      group_q[0] <= OUT_W'(half[0]) + OUT_W'(half[1]);
      group_q[1] <= '0;
    end else begin
      group_q[0] <= OUT_W'(half[0]);
      group_q[1] <= OUT_W'(half[1]);
    end
  end

  // ALIGNMENT
  if (PAD <= 0) begin : gen_no_pad
    assign sum_o = group_q;
  end else begin : gen_pad
    logic [PAD-1:0][GROUPS-1:0][OUT_W-1:0] pad_q;

    always_ff @(posedge clk_i) begin
      pad_q[0] <= group_q;
      for (int unsigned stage = 1; stage < PAD; stage++) begin
        pad_q[stage] <= pad_q[stage-1];
      end
    end

    assign sum_o = pad_q[PAD-1];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `TIC_MSD_TREE_ASSERT(a_mode_known, !$isunknown(mode_i))

  `undef TIC_MSD_TREE_ASSERT
`endif

endmodule
