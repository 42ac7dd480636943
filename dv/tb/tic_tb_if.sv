interface tic_tb_if
  import tic_pkg::*;
(
    input logic clk
);

  logic                      rst_ni;
  logic                      rst_fell;  // rst_ni fell since the last rising edge

  // CONVERTER CORE
  logic                      in_valid;
  adc_t       [   LANES-1:0] in_sample;
  logic       [   LANES-1:0] in_ovr;
  logic                      frame_sync;

  // APB4
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic       [  APB_AW-1:0] paddr;
  logic       [  APB_DW-1:0] pwdata;
  logic       [APB_DW/8-1:0] pstrb;
  logic       [         2:0] pprot;
  logic                      pready;
  logic       [  APB_DW-1:0] prdata;
  logic                      pslverr;

  // AXI4-STREAM
  logic                      tvalid;
  logic       [ TDATA_W-1:0] tdata;
  logic       [ TUSER_W-1:0] tuser;

  // ANALOG CLOCK GENERATOR
  trim_code_t [   LANES-1:0] trim_code;
  logic                      trim_update;

  logic                      irq;

  // Rising edges seen since time zero. Sampled through a clocking block it reads n at edge n.
  longint                    edge_count;

  initial begin
    edge_count = 0;
    forever @(posedge clk) edge_count <= edge_count + 1;
  end

  // A low pulse between two rising edges is never sampled low, so its falling edge is held here
  // until the next rising edge.
  initial begin
    rst_fell = 1'b0;
    fork
      forever @(negedge rst_ni) rst_fell = 1'b1;
      forever @(posedge clk) rst_fell <= 1'b0;
    join
  end

  // DRIVE SIDE
  clocking drv_cb @(posedge clk);
    default input #1step output #0;
    output in_valid;
    output in_sample;
    output in_ovr;
    output frame_sync;
    output psel;
    output penable;
    output pwrite;
    output paddr;
    output pwdata;
    output pstrb;
    output pprot;
    input rst_ni;
    input rst_fell;
    input pready;
    input prdata;
    input pslverr;
    input trim_code;
    input trim_update;
    input edge_count;
  endclocking

  // SAMPLE SIDE
  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_ni;
    input rst_fell;
    input in_valid;
    input in_sample;
    input in_ovr;
    input frame_sync;
    input psel;
    input penable;
    input pwrite;
    input paddr;
    input pwdata;
    input pstrb;
    input pready;
    input prdata;
    input pslverr;
    input tvalid;
    input tdata;
    input tuser;
    input trim_code;
    input trim_update;
    input irq;
    input edge_count;
  endclocking

endinterface
