// Coherent snapshot of the committed estimator state, read in 16-bit chunks over APB.
module tic_csr_snap
  import tic_pkg::*;
  import tic_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // First access cycle
    input  logic              access_i,
    input  logic [APB_AW-1:2] addr_i,
    input  logic [APB_DW-1:0] wdata_i,
    output logic              hit_o,
    output logic              writable_o,

    // Completing cycle
    input  logic              write_i,
    input  logic [APB_DW-1:0] write_data_i,
    output logic [APB_DW-1:0] read_data_o,

    // Committed state
    input acc_t        [ LANES-1:0][ LAGS-1:0] msd_i,
    input logic        [GROUPS-1:0]            valid_i,
    input acc_t        [ LANES-1:0]            power_i,
    input acc_signed_t [ LANES-1:0]            mean_i,
    input logic        [ LANES-1:0][VAR_W-1:0] variance_i
);

  localparam logic [APB_AW-1:0] SNAPSHOT_ADDR = 16'h1100;
  localparam logic [APB_DW-1:0] SNAPSHOT_MASK = 32'h0000_0007;  // [2:1] are read-only
  localparam int unsigned TAKE_BIT = 0;

  // ADDRESS DECODE
  logic              control_hit;
  logic              data_hit;
  snap_value_e       value_d;
  lane_idx_t         lane_d;
  logic        [1:0] word_d;
  logic              control_q;
  snap_value_e       value_q;
  logic        [1:0] word_q;

  assign value_d = snap_value_e'(addr_i[SNAP_VALUE_LSB+:3]);
  assign lane_d = addr_i[SNAP_LANE_LSB+:LANE_W];
  assign word_d = addr_i[SNAP_WORD_LSB+:2];

  assign control_hit = addr_i[APB_AW-1:2] == SNAPSHOT_ADDR[APB_AW-1:2];
  assign data_hit = (addr_i[APB_AW-1:12] == SNAP_SPACE)
      && (addr_i[SNAP_VALUE_LSB+:3] <= 3'(SNAP_VAR))
      && (32'(addr_i[SNAP_LANE_LSB+:5]) < LANES)
      && (32'(word_d) < SNAP_WORDS);

  assign hit_o = control_hit || data_hit;
  assign writable_o = control_hit && ((wdata_i & ~SNAPSHOT_MASK) == '0);

  // STORE
  snap_lane_t [ LANES-1:0] snap_q;
  logic       [GROUPS-1:0] valid_q;
  logic                    take;

  assign take = write_i && control_q && write_data_i[TAKE_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        snap_q[lane] <= '0;
      end
      valid_q <= '0;
    end else if (take) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        snap_q[lane].msd      <= msd_i[lane];
        snap_q[lane].power    <= power_i[lane];
        snap_q[lane].mean     <= mean_i[lane];
        snap_q[lane].variance <= variance_i[lane];
      end
      valid_q <= valid_i;
    end
  end

  // READ PIPELINE
  // The lane is picked in the first access cycle from the raw address, so the completing cycle only
  // selects one of 18 chunks.
  snap_lane_t lane_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_q   <= 1'b0;
      value_q     <= SNAP_C1;
      word_q      <= '0;
      lane_data_q <= '0;
    end else if (access_i) begin
      control_q <= control_hit;
      value_q   <= value_d;
      word_q    <= word_d;
      if (data_hit) begin
        lane_data_q <= snap_q[lane_d];
      end
    end
  end

  logic [       ACC_W-1:0] value;
  logic [SNAP_CHUNK_W-1:0] chunk;
  logic                    extend;

  always_comb begin
    case (value_q)
      SNAP_C1:    value = lane_data_q.msd[0];
      SNAP_C2:    value = lane_data_q.msd[1];
      SNAP_C3:    value = lane_data_q.msd[2];
      SNAP_POWER: value = lane_data_q.power;
      SNAP_MEAN:  value = lane_data_q.mean;
      default:    value = ACC_W'(lane_data_q.variance);
    endcase

    case (word_q)
      2'd0:    chunk = value[0+:SNAP_CHUNK_W];
      2'd1:    chunk = value[SNAP_CHUNK_W+:SNAP_CHUNK_W];
      default: chunk = value[2*SNAP_CHUNK_W+:SNAP_CHUNK_W];
    endcase

    extend = (value_q == SNAP_MEAN) && (word_q == 2'd2) && chunk[SNAP_CHUNK_W-1];

    if (control_q) begin
      read_data_o = APB_DW'({valid_q, 1'b0});
    end else begin
      read_data_o = {{(APB_DW - SNAP_CHUNK_W) {extend}}, chunk};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_CSR_SNAP_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `TIC_CSR_SNAP_ASSERT(a_write_is_control, write_i |-> control_q)
  `TIC_CSR_SNAP_ASSERT(a_take_copies_valid, take |=> (valid_q == $past(valid_i)))
  `TIC_CSR_SNAP_ASSERT(a_word_mapped, (access_i && data_hit) |=> (word_q != 2'd3))
  `TIC_CSR_SNAP_ASSERT(a_take_known, !$isunknown(take))

  `undef TIC_CSR_SNAP_ASSERT
`endif

endmodule
