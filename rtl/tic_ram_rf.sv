// Register file with one write port, one read port and one cycle of read latency.
module tic_ram_rf #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,   // checks only, the array has no reset
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o   // valid only in the cycle after an enabled read
);

`ifndef SYNTHESIS
  `define TIC_RAM_RF_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

`ifdef TIC_ASAP7_MACROS
  // ASAP7 REGISTER FILE MACROS
  localparam int unsigned MACRO_WORDS = 64;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_ADDR_W = 6;
  localparam int unsigned TILES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned TILED_W = TILES * MACRO_BITS;

  if (DEPTH > MACRO_WORDS) begin : gen_depth_check
    $error("tic_ram_rf: no ASAP7 register file of %0d words", DEPTH);
  end

  logic [MACRO_ADDR_W-1:0] waddr_macro;
  logic [MACRO_ADDR_W-1:0] raddr_macro;
  logic [     TILED_W-1:0] wdata_tiled;
  logic [     TILED_W-1:0] rdata_tiled;

  always_comb begin
    waddr_macro = '0;
    raddr_macro = '0;
    wdata_tiled = '0;
    waddr_macro[ADDR_W-1:0] = waddr_i;
    raddr_macro[ADDR_W-1:0] = raddr_i;
    wdata_tiled[WIDTH-1:0] = wdata_i;
  end

  for (genvar tile = 0; tile < TILES; tile++) begin : gen_tile
    fakeregfile_64x64 u_rf (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_macro),
        .rdata_out(rdata_tiled[tile*MACRO_BITS+:MACRO_BITS]),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_macro),
        .wdata_in (wdata_tiled[tile*MACRO_BITS+:MACRO_BITS]),
        .wmask_in ('1)
    );
  end

  assign rdata_o = rdata_tiled[WIDTH-1:0];

  if (TILED_W > WIDTH) begin : gen_unused_bits
    logic unused_rdata;
    assign unused_rdata = ^rdata_tiled[TILED_W-1:WIDTH];
  end
`else
  // BEHAVIORAL ARRAY
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  `TIC_RAM_RF_ASSERT(a_we_known, !$isunknown(we_i))
  `TIC_RAM_RF_ASSERT(a_re_known, !$isunknown(re_i))
  `TIC_RAM_RF_ASSERT(a_waddr_known, we_i |-> !$isunknown(waddr_i))
  `TIC_RAM_RF_ASSERT(a_raddr_known, re_i |-> !$isunknown(raddr_i))

  // The macro does not say which word a read returns while the same word is written, so callers
  // must keep the two addresses apart.
  `TIC_RAM_RF_ASSERT(a_no_collision, !(we_i && re_i && waddr_i == raddr_i))

  if (DEPTH < 2 ** ADDR_W) begin : gen_addr_range
    `TIC_RAM_RF_ASSERT(a_waddr_in_range, we_i |-> waddr_i < ADDR_W'(DEPTH))
    `TIC_RAM_RF_ASSERT(a_raddr_in_range, re_i |-> raddr_i < ADDR_W'(DEPTH))
  end

  `undef TIC_RAM_RF_ASSERT
`endif

endmodule
