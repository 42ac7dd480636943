// Single-port RAM with one cycle of read latency.
module tic_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o   // valid only in the cycle after an enabled read
);

  // Arrays up to this size stay in flops, because the flow refuses larger ones.
  localparam int unsigned FLOP_MAX_BITS = 4096;

`ifdef TIC_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS && DEPTH * WIDTH > FLOP_MAX_BITS;

  if (USE_MACRO) begin : gen_macro
`ifdef TIC_ASAP7_MACROS
    // ASAP7 FAKERAM MACROS
    if (DEPTH == 256 && WIDTH == 256) begin : gen_256x256
      fakeram7_256x256 u_ram (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end else if (DEPTH == 256 && WIDTH == 128) begin : gen_256x128
      fakeram_256x128 u_ram (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end else if (DEPTH == 256 && WIDTH == 34) begin : gen_256x34
      fakeram7_256x34 u_ram (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end else begin : gen_no_macro
      $error("tic_ram_sp: no ASAP7 macro of %0d x %0d", DEPTH, WIDTH);
    end
`endif
  end else begin : gen_flops
    // BEHAVIORAL ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Read data is the old word during a write, as in the macros.
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `define TIC_RAM_SP_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) (prop));

  `TIC_RAM_SP_ASSERT(a_addr_known, en_i |-> !$isunknown(addr_i))
  `TIC_RAM_SP_ASSERT(a_we_known, en_i |-> !$isunknown(we_i))

  if (DEPTH < 2 ** ADDR_W) begin : gen_addr_range
    `TIC_RAM_SP_ASSERT(a_addr_in_range, en_i |-> addr_i < ADDR_W'(DEPTH))
  end

  `undef TIC_RAM_SP_ASSERT
`endif

endmodule
