// Fixed delay of the per-slot estimator input, one slot per cycle.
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

`ifndef SYNTHESIS
  `define TIC_EST_DELAY_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

  if (STAGES == 0) begin : gen_stages_check
    $error("tic_est_delay needs at least one stage");
  end

  // A delay without reset becomes a ring in 64 x 64 register file macros where that saves area. One
  // macro has the area of about 800 flops. Delays with reset stay in flops because the macro has no
  // reset, and so do narrow or shallow ones, where a macro is no gain.
  localparam int unsigned RF_WORDS = 64;
  localparam int unsigned RF_BITS = 64;
  localparam int unsigned RF_FLOPS = 800;
  localparam int unsigned RF_TILES = (WIDTH + RF_BITS - 1) / RF_BITS;
  localparam bit RING = !RESET && STAGES >= 2 && STAGES <= RF_WORDS &&
      WIDTH * STAGES >= RF_FLOPS * RF_TILES;

  if (RING) begin : gen_ring
    // RING
    // The read runs STAGES - 1 words behind the write and the macro adds its cycle of read latency.
    // The ring is a power of two of at least STAGES words, so a read never meets the word being
    // written.
    localparam int unsigned PTR_W = $clog2(STAGES);
    localparam int unsigned SLOTS = 2 ** PTR_W;
    localparam logic [PTR_W-1:0] READ_AHEAD = PTR_W'(SLOTS - STAGES + 1);

    // The read pointer has its own register, so no adder sits before the macro address pins.
    logic [PTR_W-1:0] write_ptr_q;
    logic [PTR_W-1:0] read_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
        read_ptr_q  <= READ_AHEAD;
      end else begin
        write_ptr_q <= write_ptr_q + PTR_W'(1);
        read_ptr_q  <= read_ptr_q + PTR_W'(1);
      end
    end

    // The words read in the first STAGES cycles after reset are stale. Every user of a sample delay
    // qualifies the slot with control bits from a delay with reset, so those words are never used.
    tic_ram_rf #(
        .DEPTH(SLOTS),
        .WIDTH(WIDTH)
    ) u_ring (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (1'b1),
        .waddr_i(write_ptr_q),
        .wdata_i(data_i),
        .re_i   (1'b1),
        .raddr_i(read_ptr_q),
        .rdata_o(data_o)
    );

    // ASSERTIONS
`ifndef SYNTHESIS
    // A plain shift register beside the ring gives the expected output once the ring has filled.
    localparam int unsigned FILL_W = $clog2(STAGES + 1);

    logic [STAGES-1:0][WIDTH-1:0] expect_q;
    logic [FILL_W-1:0]            fill_q;  // cycles since reset, up to STAGES

    always_ff @(posedge clk_i) begin
      expect_q <= {expect_q[STAGES-2:0], data_i};
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q <= '0;
      end else if (fill_q != FILL_W'(STAGES)) begin
        fill_q <= fill_q + FILL_W'(1);
      end
    end

    `TIC_EST_DELAY_ASSERT(a_read_behind, read_ptr_q == write_ptr_q + READ_AHEAD)
    `TIC_EST_DELAY_ASSERT(a_ring_exact, fill_q == FILL_W'(STAGES) |-> data_o == expect_q[STAGES-1])
`endif
  end else begin : gen_flops
    // SHIFT REGISTER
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
  end

`ifndef SYNTHESIS
  `undef TIC_EST_DELAY_ASSERT
`endif

endmodule
